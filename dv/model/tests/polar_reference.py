"""Polar construction reference."""

from functools import lru_cache

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave

N_MAX_LOG2 = 9
N_MIN_LOG2 = 5
LLR_MAX = 127

# Sub-block interleaver pattern P(i), TS 38.212 table 5.4.1.1-1
SUBBLOCK_PATTERN = (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31)


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def ceil_log2(value):
    return (value - 1).bit_length()


def mother_code_length(K, E):
    # Apply section 5.3.1 in integers, with R_min = 1/8
    m = ceil_log2(E)
    if 8 * E <= 9 * 2 ** (m - 1) and 16 * K < 9 * E:
        n1 = m - 1
    else:
        n1 = m
    n2 = ceil_log2(8 * K)
    return 2 ** max(min(n1, n2, N_MAX_LOG2), N_MIN_LOG2)


def selection_mode(K, N, E):
    if E >= N:
        return "repetition"
    if 16 * K <= 7 * E:
        return "puncturing"
    return "shortening"


@lru_cache(maxsize=None)
def reliability_sequence(N):
    sequence = np.array([q for q in frozen_pos_table if q < N], dtype=int)
    sequence.flags.writeable = False
    return sequence


def subblock_index(N):
    """J(n) for n = 0 .. N - 1."""
    n = np.arange(N)
    pattern = np.array(SUBBLOCK_PATTERN)
    return pattern[32 * n // N] * (N // 32) + n % (N // 32)


def selected_positions(K, N, E):
    """Index into y of each e_k."""
    k = np.arange(E)
    mode = selection_mode(K, N, E)
    if mode == "repetition":
        return k % N
    if mode == "puncturing":
        return k + N - E
    return k


def untransmitted_positions(K, N, E):
    """Codeword positions that no e_k carries."""
    J = subblock_index(N)
    mode = selection_mode(K, N, E)
    if mode == "puncturing":
        return sorted(int(j) for j in J[: N - E])
    if mode == "shortening":
        return sorted(int(j) for j in J[E:])
    return []


def prefrozen_set(K, N, E):
    """Q_F,tmp of section 5.3.1.2."""
    frozen = set(untransmitted_positions(K, N, E))
    if selection_mode(K, N, E) == "puncturing":
        if 4 * E >= 3 * N:
            count = ceil_div(3 * N - 2 * E, 4)
        else:
            count = ceil_div(9 * N - 4 * E, 16)
        frozen |= set(range(count))
    return sorted(frozen)


def information_set(K, N, E):
    """Q_I,N in increasing index, with n_PC = 0."""
    frozen = np.zeros(N, dtype=bool)
    frozen[prefrozen_set(K, N, E)] = True
    sequence = reliability_sequence(N)
    candidates = sequence[~frozen[sequence]]
    if len(candidates) < K:
        raise ValueError(f"K = {K} exceeds the {len(candidates)} positions left at N = {N}, E = {E}")
    return sorted(int(q) for q in candidates[len(candidates) - K:])


def polar_transform(u):
    d = np.array(u, dtype=np.uint8) & 1
    half = 1
    while half < len(d):
        for start in range(0, len(d), 2 * half):
            d[start:start + half] ^= d[start + half:start + 2 * half]
        half *= 2
    return d


def encode(c, K, N, E):
    """E rate-matched bits from the K bits c (payload then CRC)."""
    u = np.zeros(N, dtype=np.uint8)
    u[information_set(K, N, E)] = np.asarray(c, dtype=np.uint8)[polar_precode_interleave(K)]
    d = polar_transform(u)
    y = d[subblock_index(N)]
    return y[selected_positions(K, N, E)]


def rate_recover(e_llrs, K, N, E):
    """N LLRs in codeword order, exact sums clipped to +-LLR_MAX."""
    y = np.zeros(N, dtype=np.int64)
    if selection_mode(K, N, E) == "shortening":
        y[E:] = LLR_MAX
    np.add.at(y, selected_positions(K, N, E), np.asarray(e_llrs, dtype=np.int64))
    y = np.clip(y, -LLR_MAX, LLR_MAX)
    d = np.zeros(N, dtype=np.int64)
    d[subblock_index(N)] = y
    return d
