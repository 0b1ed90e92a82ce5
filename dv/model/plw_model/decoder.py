"""Fixed-point Fast-SSCL decoder, bit exact to *Plaster-WUS decoder algorithm*.

decode() returns the outcome of one trial. schedule() returns the node
decomposition of a frozen set and its node and list-selection counts. The
list state is held as NumPy arrays with one row per active path.
"""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from . import polar

PM_MAX = 4095
LLR_MAX = 127
CRC_LENGTH = 24
CHECKED_LOW_BITS = 8

RATE0 = "RATE0"
RATE1 = "RATE1"
REPETITION = "REPETITION"
SPC = "SPC"
SPLIT = "SPLIT"


@dataclass
class Outcome:
    """Decode outcome.

    result is 'HIT', 'CRC_FAIL' or 'EARLY_STOP'. On a HIT, rnti_idx is the
    matched RNTI entry, rnti_value its value, metric the winner's path metric,
    path its final list index and bits its K decoded bits in decode order. The
    specification defines these only for a HIT, so they are None otherwise.
    """

    result: str
    rnti_idx: int | None = None
    metric: int | None = None
    bits: np.ndarray | None = None
    rnti_value: int | None = None
    path: int | None = None
    selections: int = 0
    stopped_at_bit: int | None = None
    final_bits: np.ndarray | None = None
    final_metrics: np.ndarray | None = None
    ties: int = 0  # Rate-1 or SPC inputs whose decision is a tie
    passing: list = field(default_factory=list)  # (path, rnti entry) pairs that pass


@dataclass
class Schedule:
    """Node decomposition in walk order and its counts."""

    nodes: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)
    selections: int = 0


class _EarlyStop(Exception):
    pass


# Node tree
def _classify(frozen):
    size = len(frozen)
    frozen_count = sum(frozen)
    if frozen_count == size:
        return RATE0
    if frozen_count == 0 and size <= 16:
        return RATE1
    if 2 <= size <= 32 and frozen_count == size - 1 and not frozen[-1]:
        return REPETITION
    if 4 <= size <= 16 and frozen_count == 1 and frozen[0]:
        return SPC
    return SPLIT


def _build(frozen, offset, size):
    kind = _classify(frozen[offset:offset + size])
    if kind != SPLIT:
        return (kind, offset, size)
    half = size // 2
    return (SPLIT, offset, size, _build(frozen, offset, half), _build(frozen, offset + half, half))


@lru_cache(maxsize=256)
def _tree(frozen_key):
    frozen = tuple(bool(b) for b in frozen_key)
    return _build(frozen, 0, len(frozen))


def _selections(kind, size, list_size):
    if kind == REPETITION:
        return 1
    if kind == RATE1:
        return min(list_size - 1, size)
    if kind == SPC:
        return max(min(list_size, size) - 1, 0)
    return 0


def schedule(frozen, L):
    """Node list [(type, offset, size)] in walk order with counts.

    counts holds the number of nodes of each type (SPLIT counts internal
    nodes that compute f and g) and 'selections', the list selections at
    list size L. A repetition node always makes one selection, also at L = 1.
    """
    tree = _tree(tuple(bool(b) for b in frozen))
    result = Schedule(counts={RATE0: 0, RATE1: 0, REPETITION: 0, SPC: 0, SPLIT: 0})

    def walk(node):
        kind = node[0]
        result.nodes.append((kind, node[1], node[2]))
        result.counts[kind] += 1
        if kind == SPLIT:
            walk(node[3])
            walk(node[4])
        else:
            result.selections += _selections(kind, node[2], L)

    walk(tree)
    result.counts["selections"] = result.selections
    result.counts["splits"] = result.selections
    return result


def bit_plan(K, A):
    """CRC work per decoded bit: (is_crc, value, start).

    For decode-order bit k, is_crc[k] tells whether it is CRC bit j =
    value[k]; otherwise value[k] is r(A - 1 - i), the syndrome contribution
    of payload bit i. start is the initial syndrome. Syndrome bit j is bit
    23 - j of these values.
    """
    pattern = polar.interleaver(K)
    remainder = polar.crc_remainder_table(A)
    is_crc = pattern >= A
    value = np.array([int(p) - A if p >= A else remainder[A - 1 - int(p)] for p in pattern], dtype=np.int64)
    start = 0
    for t in range(A, A + CRC_LENGTH):
        start ^= remainder[t]
    return is_crc, value, start


# List state
class _State:
    def __init__(self, llr, K, A, L, rntis, depth_count, crc_bits=CRC_LENGTH):
        self.L = L
        self.K = K
        self.A = A
        self.pm = np.zeros(1, dtype=np.int64)
        self.syndrome = np.zeros(1, dtype=np.int64)
        self.fail = np.zeros(1, dtype=bool)
        self.bits = np.zeros((1, K), dtype=np.int8)
        self.alpha = [None] * (depth_count + 1)
        self.beta = [None] * (depth_count + 1)
        self.alpha[0] = np.asarray(llr, dtype=np.int64).reshape(1, -1)
        self.bit_count = 0
        self.selections = 0
        self.early_stop = True
        self.ties = 0
        self.pattern = polar.interleaver(K)
        remainder = polar.crc_remainder_table(A)
        self.remainder = remainder
        start = 0
        for t in range(A, A + CRC_LENGTH):
            start ^= remainder[t]
        self.syndrome[0] = start
        values = [value for _, value in rntis]
        self.check = np.zeros(CRC_LENGTH, dtype=bool)
        self.expect = np.zeros(CRC_LENGTH, dtype=np.int64)
        self.check[:min(CHECKED_LOW_BITS, crc_bits)] = True
        for j in range(CHECKED_LOW_BITS, crc_bits):
            bit_set = {(value >> (CRC_LENGTH - 1 - j)) & 1 for value in values}
            if len(bit_set) == 1:
                self.check[j] = True
                self.expect[j] = bit_set.pop()

    def permute(self, parents):
        self.pm = self.pm[parents]
        self.syndrome = self.syndrome[parents]
        self.fail = self.fail[parents]
        self.bits = self.bits[parents]
        for level, array in enumerate(self.alpha):
            if array is not None:
                self.alpha[level] = array[parents]
        for level, array in enumerate(self.beta):
            if array is not None:
                self.beta[level] = array[parents]

    def select(self, metrics):
        """Keep the best min(L, 2P) of candidates 2p + b; return parents and bits."""
        flat = metrics.reshape(-1)
        order = np.argsort(flat, kind="stable")[: min(self.L, flat.size)]
        parents = order // 2
        choice = order % 2
        self.permute(parents)
        self.pm = flat[order]
        self.selections += 1
        return parents, choice

    def apply_bits(self, decoded):
        """Apply decoded bits (P, count) in decode order to bits, S and F."""
        for column in range(decoded.shape[1]):
            k = self.bit_count
            u = decoded[:, column].astype(np.int64)
            self.bits[:, k] = u
            index = int(self.pattern[k])
            if index < self.A:
                self.syndrome ^= u * self.remainder[self.A - 1 - index]
            else:
                j = index - self.A
                shift = CRC_LENGTH - 1 - j
                self.syndrome ^= u << shift
                if self.check[j]:
                    self.fail |= ((self.syndrome >> shift) & 1) != self.expect[j]
            self.bit_count += 1
            if self.early_stop and self.fail.all():
                raise _EarlyStop()


def _clip_pm(values):
    return np.clip(values, 0, PM_MAX)


def _f(alpha):
    half = alpha.shape[1] // 2
    left = alpha[:, :half]
    right = alpha[:, half:]
    sign = np.where((left < 0) != (right < 0), -1, 1)
    return sign * np.minimum(np.abs(left), np.abs(right))


def _g(alpha, beta):
    half = alpha.shape[1] // 2
    left = alpha[:, :half]
    right = alpha[:, half:]
    return np.clip(np.where(beta == 0, right + left, right - left), -LLR_MAX, LLR_MAX)


def _node(state, node, depth):
    kind, _, size = node[0], node[1], node[2]
    alpha = state.alpha[depth]

    if kind == SPLIT:
        state.alpha[depth + 1] = _f(alpha)
        beta_left = _node(state, node[3], depth + 1)
        state.beta[depth] = beta_left
        state.alpha[depth + 1] = _g(state.alpha[depth], beta_left)
        beta_right = _node(state, node[4], depth + 1)
        beta_left = state.beta[depth]
        state.beta[depth] = None
        return np.concatenate([beta_left ^ beta_right, beta_right], axis=1)

    magnitude = np.abs(alpha)
    hard = (alpha < 0).astype(np.int64)

    if kind == RATE0:
        state.pm = _clip_pm(state.pm + np.where(alpha < 0, magnitude, 0).sum(axis=1))
        return np.zeros_like(hard)

    if kind == REPETITION:
        metric0 = _clip_pm(state.pm + np.where(alpha < 0, magnitude, 0).sum(axis=1))
        metric1 = _clip_pm(state.pm + np.where(alpha > 0, magnitude, 0).sum(axis=1))
        _, choice = state.select(np.stack([metric0, metric1], axis=1))
        beta = np.repeat(choice.reshape(-1, 1), size, axis=1).astype(np.int64)
        state.apply_bits(choice.reshape(-1, 1))
        return beta

    order = np.argsort(magnitude, axis=1, kind="stable")
    beta = hard.copy()
    rows = np.arange(beta.shape[0])

    # Count zero inputs, where another decoder may decide either way
    state.ties += int(np.sum(magnitude == 0))

    if kind == RATE1:
        splits = min(state.L - 1, size)
        for t in range(splits):
            position = order[:, t]
            flipped = _clip_pm(state.pm + magnitude[rows, position])
            parents, choice = state.select(np.stack([state.pm, flipped], axis=1))
            beta = beta[parents]
            order = order[parents]
            magnitude = np.abs(state.alpha[depth])
            rows = np.arange(beta.shape[0])
            beta[rows, order[:, t]] ^= choice
        state.apply_bits(polar.polar_transform(beta))
        return beta

    # SPC node
    first = order[:, 0]
    odd = beta.sum(axis=1) % 2 == 1
    state.ties += int(np.sum(odd & (magnitude[rows, first] == magnitude[rows, order[:, 1]])))
    beta[rows, first] ^= odd.astype(np.int64)
    state.pm = _clip_pm(state.pm + np.where(odd, magnitude[rows, first], 0))
    splits = min(state.L, size)
    for t in range(1, splits):
        position = order[:, t]
        first = order[:, 0]
        first_magnitude = magnitude[rows, first]
        agrees = beta[rows, first] == hard[rows, first]
        flipped = _clip_pm(state.pm + magnitude[rows, position]
                           + np.where(agrees, first_magnitude, -first_magnitude))
        parents, choice = state.select(np.stack([state.pm, flipped], axis=1))
        beta = beta[parents]
        order = order[parents]
        hard = hard[parents]
        magnitude = np.abs(state.alpha[depth])
        rows = np.arange(beta.shape[0])
        beta[rows, order[:, t]] ^= choice
        beta[rows, order[:, 0]] ^= choice
    state.apply_bits(polar.polar_transform(beta)[:, 1:])
    return beta


def decode(llr, frozen, K, A, L, rntis, early_stop=True, crc_bits=CRC_LENGTH):
    """Decode one trial.

    llr: N channel LLRs in codeword order (ints, -127..127); frozen: bool
    array of length N; rntis: list of (entry_index, value) of the
    candidate's RNTI set. Returns an Outcome. With early_stop False the
    decoder runs to the end and fills final_bits and final_metrics (the
    final list in order); the outcome is the same either way. crc_bits
    below 24 is a measurement knob outside the specification: only CRC bits
    0 to crc_bits - 1 are checked, during and after the decode.
    """
    llr = np.asarray(llr, dtype=np.int64)
    frozen = np.asarray(frozen, dtype=bool)
    N = llr.size
    assert frozen.size == N and int((~frozen).sum()) == K and K == A + CRC_LENGTH
    assert L in (1, 2, 4, 8)
    assert np.all(np.abs(llr) <= LLR_MAX)
    depth_count = N.bit_length() - 1
    tree = _tree(tuple(bool(b) for b in frozen))
    entries = sorted((int(index), int(value)) for index, value in rntis)
    state = _State(llr, K, A, L, entries, depth_count, crc_bits)
    final_mask = ((1 << crc_bits) - 1) << (CRC_LENGTH - crc_bits)
    state.early_stop = early_stop
    try:
        _node(state, tree, 0)
    except _EarlyStop:
        return Outcome("EARLY_STOP", selections=state.selections, stopped_at_bit=state.bit_count)

    return _final(state, entries, final_mask)


def _final(state, entries, final_mask):
    """Outcome of the final list: the lowest unflagged path that passes for some RNTI."""
    final = dict(selections=state.selections, ties=state.ties, final_bits=state.bits.astype(int),
                 final_metrics=state.pm.copy())
    passing = [(path, index) for path in range(state.pm.size) if not state.fail[path]
               for index, value in entries if int(state.syndrome[path]) & final_mask == value & final_mask]
    final["passing"] = passing
    if passing:
        path, index = passing[0]
        value = dict(entries)[index]
        return Outcome("HIT", rnti_idx=index, metric=int(state.pm[path]), bits=state.bits[path].astype(int),
                       rnti_value=value, path=path, **final)
    if state.fail.all():
        return Outcome("EARLY_STOP", stopped_at_bit=state.bit_count, **final)
    return Outcome("CRC_FAIL", **final)


def check_decisions(K, A, rntis, steps):
    """CRC check alone on given list decisions, as the decoder hands them over.

    steps is a list of ("perm", parents) and ("bits", decoded) in decode
    order, with decoded an array (paths, count) of bits in decode order.
    Every step is applied, so a trial whose paths all fail ends as
    EARLY_STOP with its final list. Path metrics are not modelled.
    """
    entries = sorted((int(index), int(value)) for index, value in rntis)
    state = _State(np.zeros(1, dtype=np.int64), K, A, 1, entries, 0)
    state.early_stop = False
    for kind, data in steps:
        if kind == "perm":
            state.permute(np.asarray(data, dtype=int))
        else:
            state.apply_bits(np.asarray(data, dtype=np.int64))
    return _final(state, entries, (1 << CRC_LENGTH) - 1)
