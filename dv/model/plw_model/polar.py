"""Polar code construction, rate matching and recovery, CRC attachment.

Follows the document *Plaster-WUS interface specification*, section "Rate
recovery and code construction", with TS 38.212 sections 5.3.1 and 5.4.1.
py3gpp supplies the reliability sequence, the input interleaver, the CRC, the
polar transform and repetition rate matching. N selection, puncturing,
shortening and the pre-frozen set are implemented here because py3gpp 0.6.0
does not have them.
"""

from functools import lru_cache

import numpy as np
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar, subblock_interleaving

CRC_LENGTH = 24
N_MAX_LOG2 = 9
N_MIN_LOG2 = 5
K_IL_MAX = 164
LLR_MAX = 127

# CRC24C generator, bit i is the coefficient of x^i
CRC24C_POLY = sum(1 << d for d in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))


def code_params(A, E):
    """Return (K, N, mode) for payload size A and E soft bits (TS 38.212 5.3.1)."""
    K = A + CRC_LENGTH
    ceil_log2_e = (E - 1).bit_length()
    if 8 * E <= 9 * (1 << (ceil_log2_e - 1)) and 16 * K < 9 * E:
        n1 = ceil_log2_e - 1
    else:
        n1 = ceil_log2_e
    n2 = (8 * K - 1).bit_length()
    n = max(min(n1, n2, N_MAX_LOG2), N_MIN_LOG2)
    N = 1 << n
    if E >= N:
        mode = "repetition"
    elif 16 * K <= 7 * E:
        mode = "puncturing"
    else:
        mode = "shortening"
    return K, N, mode


@lru_cache(maxsize=None)
def _subblock_pattern(N):
    return tuple(int(j) for j in subblock_interleaving(np.arange(N)))


def subblock_pattern(N):
    """J(n) of TS 38.212 5.4.1.1 as an int array of length N."""
    return np.array(_subblock_pattern(N), dtype=int)


@lru_cache(maxsize=None)
def _reliability(N):
    order = [int(q) for q in frozen_pos_table if q < N]
    return tuple(order)


def reliability_order(N):
    """Positions below N from least to most reliable (TS 38.212 Table 5.3.1.2-1)."""
    return np.array(_reliability(N), dtype=int)


def _mode(K, N, E):
    if E >= N:
        return "repetition"
    return "puncturing" if 16 * K <= 7 * E else "shortening"


@lru_cache(maxsize=None)
def _frozen(K, N, E):
    pattern = subblock_pattern(N)
    mode = _mode(K, N, E)
    pre = np.zeros(N, dtype=bool)
    if mode == "puncturing":
        pre[pattern[: N - E]] = True
        if 4 * E >= 3 * N:
            limit = (3 * N - 2 * E + 3) // 4
        else:
            limit = (9 * N - 4 * E + 15) // 16
        pre[:limit] = True
    elif mode == "shortening":
        pre[pattern[E:]] = True
    order = [q for q in _reliability(N) if not pre[q]]
    if len(order) < K:
        raise ValueError(f"K = {K} does not fit N = {N}, E = {E}")
    frozen = np.ones(N, dtype=bool)
    frozen[order[len(order) - K:]] = False
    return tuple(frozen)


def frozen_mask(K, N, E):
    """Frozen set as a bool array of length N, True for frozen."""
    return np.array(_frozen(K, N, E), dtype=bool)


def info_positions(K, N, E):
    return np.flatnonzero(~frozen_mask(K, N, E))


@lru_cache(maxsize=None)
def _interleaver(K):
    return tuple(int(p) for p in polar_precode_interleave(K))


def interleaver(K):
    """Input interleaver pattern of TS 38.212 5.3.1.1 (K_IL,max = 164)."""
    if K > K_IL_MAX:
        raise ValueError("K above 164")
    return np.array(_interleaver(K), dtype=int)


def polar_transform(u):
    """x = u G_N over GF(2), with G_N the Kronecker power of [[1, 0], [1, 1]]."""
    x = np.array(u, dtype=np.int64) & 1
    N = x.shape[-1]
    half = 1
    while half < N:
        x = x.reshape(-1, 2 * half)
        x[:, :half] ^= x[:, half:]
        half *= 2
    return x.reshape(-1)[:N] if np.ndim(u) == 1 else x.reshape(np.shape(u))


def crc_attach(payload_bits, rnti):
    """Payload followed by CRC24C over 24 ones and the payload, last 16 bits XOR RNTI."""
    a = np.asarray(payload_bits, dtype=int)
    block = np.concatenate([np.ones(CRC_LENGTH, dtype=int), a])
    coded = nrCRCEncode(block, "24C", mask=int(rnti)).reshape(-1)
    return coded[CRC_LENGTH:].astype(int)


def rate_match(x, N, E, K):
    """E code bits from the N-bit codeword x."""
    y = np.asarray(x, dtype=int)[subblock_pattern(N)]
    mode = _mode(K, N, E)
    if mode == "repetition":
        return y[np.arange(E) % N]
    if mode == "puncturing":
        return y[N - E:].copy()
    return y[:E].copy()


def encode(c_bits, K, N, E):
    """E rate-matched code bits for the K bits c (payload then CRC)."""
    c = np.asarray(c_bits, dtype=int)
    assert c.shape == (K,)
    info = info_positions(K, N, E)
    u = np.zeros(N, dtype=int)
    u[info] = c[interleaver(K)]
    x = polar_transform(u)
    e = rate_match(x, N, E, K)

    # Compare with py3gpp where it applies, no pre-frozen position
    if E >= N:
        _, ref_info = generate_5g_ranking(int(K), int(N))
        assert np.array_equal(np.sort(ref_info), info), "frozen set differs from py3gpp"
        ref_x = nrPolarEncode(c, E, nmax=N.bit_length() - 1, iil=True)
        assert np.array_equal(ref_x, x), "polar encoding differs from py3gpp"
        ref_e = nrRateMatchPolar(ref_x, K, E)
        assert np.array_equal(ref_e, e), "rate matching differs from py3gpp"
    return e


def clip(values, limit=LLR_MAX):
    return np.clip(values, -limit, limit)


def rate_recover(e_llrs, K, N, E):
    """N channel LLRs in codeword order from E soft bits (ints, -127..127)."""
    e = np.asarray(e_llrs, dtype=np.int64)
    assert e.shape == (E,)
    mode = _mode(K, N, E)
    buffer = np.zeros(N, dtype=np.int64)
    if mode == "repetition":
        np.add.at(buffer, np.arange(E) % N, e)
    elif mode == "puncturing":
        buffer[N - E:] = e
    else:
        buffer[:E] = e
        buffer[E:] = LLR_MAX
    buffer = clip(buffer)
    llr = np.zeros(N, dtype=np.int64)
    llr[subblock_pattern(N)] = buffer
    return llr


def crc_remainder_table(A):
    """r(t) = x^(24 + t) mod g for t = 0 .. A + 23, as ints (bit 23 - j is S_j)."""
    table = []
    value = 1 << CRC_LENGTH
    value ^= CRC24C_POLY
    for _ in range(A + CRC_LENGTH):
        table.append(value)
        value <<= 1
        if value >> CRC_LENGTH:
            value ^= CRC24C_POLY
    return table
