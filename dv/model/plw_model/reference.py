"""Floating-point successive-cancellation list decoder.

A plain bit-by-bit CA-SCL decoder used as the reference for the fixed-point
decoder: no clipping, no special nodes, and the CRC checked only at the end.
At L = 1 it is a plain SC decoder. The f function is min-sum with the path
metric increment |LLR| on a decision against the LLR, or, when exact is set,
box-plus with the exact increment ln(1 + exp(-(1 - 2u) LLR)).
"""

from dataclasses import dataclass

import numpy as np

from . import polar


@dataclass
class FloatOutcome:
    """Outcome of the floating-point decoder.

    result is 'HIT' or 'CRC_FAIL'; bits are the K bits of list index 0 (or
    of the winner on a HIT) in decode order; peak is the largest internal
    LLR magnitude seen.
    """

    result: str
    rnti_idx: int | None
    bits: np.ndarray
    metric: float
    peak: float


def _f(alpha, exact):
    half = alpha.shape[1] // 2
    left = alpha[:, :half]
    right = alpha[:, half:]
    if exact:
        return 2.0 * np.arctanh(np.clip(np.tanh(left / 2.0) * np.tanh(right / 2.0),
                                        -1 + 1e-15, 1 - 1e-15))
    sign = np.where((left < 0) != (right < 0), -1.0, 1.0)
    return sign * np.minimum(np.abs(left), np.abs(right))


def _g(alpha, beta):
    half = alpha.shape[1] // 2
    return alpha[:, half:] + (1 - 2 * beta) * alpha[:, :half]


class _FloatList:
    def __init__(self, llr, frozen, L, K, exact):
        self.frozen = frozen
        self.L = L
        self.exact = exact
        self.pm = np.zeros(1)
        self.bits = np.zeros((1, K), dtype=np.int8)
        self.count = 0
        depth = llr.size.bit_length()
        self.alpha = [None] * depth
        self.beta = [None] * depth
        self.alpha[0] = llr.reshape(1, -1).astype(float)
        self.peak = float(np.max(np.abs(llr))) if llr.size else 0.0

    def permute(self, parents):
        self.pm = self.pm[parents]
        self.bits = self.bits[parents]
        for level, array in enumerate(self.alpha):
            if array is not None:
                self.alpha[level] = array[parents]
        for level, array in enumerate(self.beta):
            if array is not None:
                self.beta[level] = array[parents]

    def _increments(self, value):
        """Path metric increments for deciding 0 and 1."""
        if self.exact:
            return np.logaddexp(0.0, -value), np.logaddexp(0.0, value)
        penalty = np.abs(value)
        return np.where(value < 0, penalty, 0.0), np.where(value > 0, penalty, 0.0)

    def node(self, offset, size, depth):
        alpha = self.alpha[depth]
        if size == 1:
            value = alpha[:, 0]
            zero, one = self._increments(value)
            if self.frozen[offset]:
                self.pm = self.pm + zero
                return np.zeros((alpha.shape[0], 1), dtype=np.int64)
            metrics = np.stack([self.pm + zero, self.pm + one], axis=1).reshape(-1)
            order = np.argsort(metrics, kind="stable")[: min(self.L, metrics.size)]
            self.permute(order // 2)
            self.pm = metrics[order]
            choice = (order % 2).astype(np.int64)
            self.bits[:, self.count] = choice
            self.count += 1
            return choice.reshape(-1, 1)
        half = size // 2
        self.alpha[depth + 1] = _f(alpha, self.exact)
        self.peak = max(self.peak, float(np.max(np.abs(self.alpha[depth + 1]))))
        beta_left = self.node(offset, half, depth + 1)
        self.beta[depth] = beta_left
        self.alpha[depth + 1] = _g(self.alpha[depth], beta_left)
        self.peak = max(self.peak, float(np.max(np.abs(self.alpha[depth + 1]))))
        beta_right = self.node(offset + half, half, depth + 1)
        beta_left = self.beta[depth]
        self.beta[depth] = None
        return np.concatenate([beta_left ^ beta_right, beta_right], axis=1)


def scl_decode(llr, frozen, K, A, L, rntis, exact=False):
    """Floating-point CA-SCL decode; rntis is a list of (entry_index, value)."""
    llr = np.asarray(llr, dtype=float)
    frozen = np.asarray(frozen, dtype=bool)
    state = _FloatList(llr, frozen, L, K, exact)
    state.node(0, llr.size, 0)
    pattern = polar.interleaver(K)
    entries = sorted((int(i), int(v)) for i, v in rntis)
    for path in range(state.pm.size):
        c = np.zeros(K, dtype=int)
        c[pattern] = state.bits[path]
        for index, value in entries:
            if np.array_equal(polar.crc_attach(c[:A], value), c):
                return FloatOutcome("HIT", index, state.bits[path].astype(int),
                                    float(state.pm[path]), state.peak)
    return FloatOutcome("CRC_FAIL", None, state.bits[0].astype(int), float(state.pm[0]), state.peak)
