"""Decoder statistics helpers"""

import math
import sys
from pathlib import Path

import numpy as np
from scipy.stats import binom

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from plw_model import decoder, polar, reference, scramble, stats  # noqa: E402

TARGET_BLER = 0.01
GAP_LIMIT_DB = 0.25
CRC_BITS = 24

# Soft bits carry a noise standard deviation of this many LLR units
LLR_SCALE = 4.0

# Any valid 16-bit RNTI and a common-scrambling c_init (cell ID 1)
RNTI = 0x4A1C
C_INIT = 1

# Payloads measured: (A, aggregation level)
CASES = ((12, 1), (140, 2))
LIST_SIZES = (1, 2, 4, 8)


def sigma_of(esn0_db):
    """Noise standard deviation per real dimension for unit-amplitude bits at Es/N0 per QPSK symbol."""
    return math.sqrt(10.0 ** (-esn0_db / 10.0))


def quantize(values):
    """Round and clip to the 8-bit buffer format."""
    return np.clip(np.rint(values), -128, 127).astype(np.int8)


def code_of(A, level):
    E = 108 * level
    K, N, _ = polar.code_params(A, E)
    return K, N, E, polar.frozen_mask(K, N, E)


def trial(rng, A, level, L, esn0_db):
    """One transmission decoded twice; returns (fixed-point error, floating-point error)."""
    K, N, E, frozen = code_of(A, level)
    sigma = sigma_of(esn0_db)

    # Encode and send
    payload = rng.integers(0, 2, A)
    c = polar.crc_attach(payload, RNTI)
    code = polar.encode(c, K, N, E)
    sent = scramble.scramble_bits(code, C_INIT)
    received = (1.0 - 2.0 * sent) + rng.normal(0.0, sigma, E)
    wanted = c[polar.interleaver(K)]

    # Decode the 8-bit buffer values with the fixed-point model
    soft = scramble.descramble(quantize(received * LLR_SCALE / sigma), C_INIT)
    fixed = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L, [(0, RNTI)])
    fixed_good = fixed.result == "HIT" and np.array_equal(fixed.bits, wanted)

    # Decode the exact channel LLRs in floating point
    llr = 2.0 * received / sigma ** 2 * (1 - 2 * scramble.sequence(C_INIT, E))
    floating = reference.scl_decode(stats.rate_recover_float(llr, K, N, E), frozen, K, A, L, [(0, RNTI)],
                                    exact=True)
    float_good = floating.result == "HIT" and np.array_equal(floating.bits, wanted)
    return int(not fixed_good), int(not float_good)


def fixed_trial(rng, A, level, L, esn0_db):
    """Fixed-point decode alone; returns 1 on a block error."""
    K, N, E, frozen = code_of(A, level)
    sigma = sigma_of(esn0_db)
    c = polar.crc_attach(rng.integers(0, 2, A), RNTI)
    sent = scramble.scramble_bits(polar.encode(c, K, N, E), C_INIT)
    received = (1.0 - 2.0 * sent) + rng.normal(0.0, sigma, E)
    soft = scramble.descramble(quantize(received * LLR_SCALE / sigma), C_INIT)
    out = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L, [(0, RNTI)])
    return int(not (out.result == "HIT" and np.array_equal(out.bits, c[polar.interleaver(K)])))


def noise_trial(rng, A, level, L, crc_bits, rnti_count=1):
    """Noise-only candidate; returns 1 when the decoder reports a HIT."""
    K, N, E, frozen = code_of(A, level)
    soft = scramble.descramble(quantize(rng.normal(0.0, LLR_SCALE, E)), C_INIT)
    rntis = [(index, (RNTI + 0x111 * index) & 0xFFFF) for index in range(rnti_count)]
    out = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L, rntis, crc_bits=crc_bits)
    return int(out.result == "HIT")


def clopper_pearson(errors, trials, confidence=0.95):
    return stats.clopper_pearson(errors, trials, confidence)


def false_bound(L, rnti_count, crc_bits):
    return stats.false_detection_bound(L, rnti_count, crc_bits)


def rng_for(*key):
    """Independent generator per job, from integer keys."""
    return np.random.default_rng(np.random.SeedSequence([int(k) for k in key]))


def split(total, chunks):
    sizes = [total // chunks + (1 if i < total % chunks else 0) for i in range(chunks)]
    return [size for size in sizes if size]


def crossing(points, floor=1e-6):
    """Es/N0 where a falling BLER curve first drops below 1%, log-linear between the bracketing points.

    points is [(esn0, rate)] in increasing Es/N0. Returns None when no pair brackets 1%.
    """
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= TARGET_BLER > y1:
            low = math.log(max(y1, floor))
            t = (math.log(y0) - math.log(TARGET_BLER)) / (math.log(y0) - low)
            return x0 + t * (x1 - x0)
    return None


def crossing_bounds(counts):
    """Crossing of the curve, of its upper and of its lower Clopper-Pearson bounds.

    counts is [(esn0, errors, trials)]. The upper-bound curve crosses last, so
    it gives the late end of the range.
    """
    rate = [(x, e / n) for x, e, n in counts]
    upper = [(x, clopper_pearson(e, n)[1]) for x, e, n in counts]
    lower = [(x, clopper_pearson(e, n)[0]) for x, e, n in counts]
    return crossing(rate), crossing(lower), crossing(upper)


def fewest_errors(trials, rate_low, alpha=1e-3):
    """Smallest error count that Binomial(trials, rate_low) reaches with probability above 1 - alpha."""
    return int(binom.ppf(alpha, trials, rate_low))


def most_errors(trials, rate_high, alpha=1e-3):
    """Largest error count that Binomial(trials, rate_high) stays at or below with probability 1 - alpha."""
    return int(binom.ppf(1.0 - alpha, trials, rate_high))
