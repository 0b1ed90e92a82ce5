"""Transmit-side helpers for building LLR buffer images.

These use py3gpp through plw_model.polar (CRC with RNTI mask, polar encoding
and repetition rate matching) and the scrambling sequence.
"""

import numpy as np

from . import fetch, polar, scramble


def candidate_soft_bits(cfg, occasion, cand, payload, rnti, amplitude=40, noise=0, rng=None):
    """E soft bits (int8 values) that carry payload with CRC masked by rnti on cand.

    occasion is the OccasionList of the command (for the scrambling init).
    Positive soft bits favour 0. Gaussian noise of standard deviation noise
    is added before rounding and clipping to -128..127.
    """
    cls = cfg.size_classes[cand.size_class]
    A = cls.payload_size
    E = 108 * cand.level
    K, N, _ = polar.code_params(A, E)
    c = polar.crc_attach(np.asarray(payload, dtype=int), rnti)
    bits = polar.encode(c, K, N, E)
    c_init = occasion.c_init_ue if cand.ue_scrambling else occasion.c_init_common
    sent = scramble.scramble_bits(bits, c_init)
    soft = amplitude * (1 - 2 * sent).astype(float)
    if noise:
        rng = rng or np.random.default_rng()
        soft = soft + rng.normal(0.0, noise, soft.size)
    return np.clip(np.rint(soft), -128, 127).astype(np.int8)


def place(buffer, cfg, cmd, cand, soft):
    """Write a candidate's soft bits into a (1024, 16) int8 buffer image."""
    return fetch.write_candidate(buffer, cfg, cmd, cand.first_cce, cand.al_log2, soft)


def noise_buffer(rng, scale=30):
    """Buffer image of Gaussian noise with standard deviation scale."""
    values = np.clip(np.rint(rng.normal(0.0, scale, (fetch.BUFFER_BEATS, fetch.LLRS_PER_BEAT))), -128, 127)
    return values.astype(np.int8)


def two_passing_soft_bits(rng, A, level, rnti=0x1111, L=8, attempts=50):
    """E soft bits (before scrambling) on which two list paths pass the CRC.

    A second payload differs from the first in a few late payload bits. It
    is tried first with flips whose CRC difference lies in the last 16 CRC
    bits only, so with the second RNTI set to the first XOR that difference
    both words carry the same CRC bits, and then with the last one or two
    payload bits flipped and RNTI 0x2222. The code bits where the two words
    differ are erased (0). Returns
    (soft, rntis, outcome) or None when no attempt gives two passing paths at
    list size L.
    """
    from itertools import combinations

    from . import decoder

    E = 108 * level
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    remainder = polar.crc_remainder_table(A)
    late = [int(p) for p in polar.interleaver(K) if p < A][::-1][:16]
    flips = []
    for size in (1, 2, 3, 4):
        for group in combinations(late, size):
            delta = 0
            for i in group:
                delta ^= remainder[A - 1 - i]
            if delta and delta >> 16 == 0:
                flips.append((group, delta))
    flips = flips[:attempts]
    for _ in range(attempts):
        flips.append((tuple(late[:int(rng.integers(1, 3))]), rnti ^ 0x2222))
    for group, delta in flips:
        first = rng.integers(0, 2, A)
        second = first.copy()
        second[list(group)] ^= 1
        rntis = (rnti, rnti ^ delta)
        code_first = polar.encode(polar.crc_attach(first, rntis[0]), K, N, E)
        code_second = polar.encode(polar.crc_attach(second, rntis[1]), K, N, E)
        soft = np.where(code_first == code_second, np.where(code_first == 0, 20, -20), 0).astype(np.int8)
        outcome = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L,
                                 [(0, rntis[0]), (1, rntis[1])])
        if len(outcome.passing) > 1:
            return soft, rntis, outcome
    return None
