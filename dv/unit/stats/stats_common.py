"""Decoder statistics helpers"""

import math
import os
import sys
from pathlib import Path

# One BLAS thread per worker, so the process count alone sets the load
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
from scipy.stats import beta, binom  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from plw_model import stats  # noqa: E402

TARGET_BLER = 0.01
GAP_LIMIT_DB = 0.25
CRC_BITS = 24

# Any valid 16-bit RNTI and a common-scrambling c_init (cell ID 1)
RNTI = 0x4A1C
C_INIT = 1

# Payloads measured: (A, aggregation level), at the highest code rate and with repetition
CASES = ((12, 1), (140, 2))
REPETITION_CASES = ((12, 16), (140, 16))
LIST_SIZES = (1, 2, 4, 8)

_channels = {}


def channel(A, level):
    """Channel of one payload and aggregation level, built once per process."""
    key = (A, level)
    if key not in _channels:
        _channels[key] = stats.Channel(A, level, RNTI, C_INIT)
    return _channels[key]


def rng_for(*key):
    """Independent generator per job, from integer keys."""
    return np.random.default_rng(np.random.SeedSequence([int(k) for k in key]))


def point_rng(seed, stream, A, level, L, esn0, *extra):
    """Generator of one Es/N0 point of a payload, level and list size.

    The AL1 and AL2 points keep the keys of their recorded runs, and every other
    level adds itself to the key.
    """
    esn0_key = int(round((esn0 + 20) * 100))
    levels = [] if (A, level) in CASES else [level]
    return rng_for(seed, stream, A, *levels, L, esn0_key, *extra)


def split(total, size):
    """Chunk sizes of at most size that add up to total."""
    chunks = max(1, -(-total // size))
    sizes = [total // chunks + (1 if i < total % chunks else 0) for i in range(chunks)]
    return [s for s in sizes if s]


def clopper_pearson(errors, trials, confidence=0.95):
    return stats.clopper_pearson(errors, trials, confidence)


def upper_one_sided(errors, trials, confidence=0.95):
    """One-sided upper Clopper-Pearson bound."""
    return 1.0 if errors == trials else float(beta.ppf(confidence, errors + 1, trials - errors))


def false_bound(L, rnti_count, crc_bits=CRC_BITS):
    return stats.false_detection_bound(L, rnti_count, crc_bits)


def fewest_errors(trials, rate_low, alpha=1e-3):
    """Smallest error count that Binomial(trials, rate_low) reaches with probability above 1 - alpha."""
    return int(binom.ppf(alpha, trials, rate_low))


def most_errors(trials, rate_high, alpha=1e-3):
    """Largest error count that Binomial(trials, rate_high) stays at or below with probability 1 - alpha."""
    return int(binom.ppf(1.0 - alpha, trials, rate_high))


# BLER crossing
def logistic_fit(x, errors, trials, iterations=40):
    """Maximum-likelihood fit of logit(p) = a + b (x - mean x), batched over leading axes.

    errors and trials have shape (..., P). Returns a, b and the centre.
    """
    x = np.asarray(x, dtype=float)
    centre = x.mean()
    t = x - centre
    errors = np.asarray(errors, dtype=float)
    trials = np.asarray(trials, dtype=float)
    rate = np.clip(errors.sum(-1) / trials.sum(-1), 1e-6, 1 - 1e-6)
    a = np.log(rate / (1 - rate))
    b = np.full_like(a, -3.0)
    for _ in range(iterations):
        p = 1.0 / (1.0 + np.exp(-(a[..., None] + b[..., None] * t)))
        w = trials * p * (1 - p)
        r = errors - trials * p
        g0, g1 = r.sum(-1), (r * t).sum(-1)
        h00, h01, h11 = w.sum(-1), (w * t).sum(-1), (w * t * t).sum(-1)
        det = h00 * h11 - h01 * h01
        det = np.where(np.abs(det) < 1e-12, 1e-12, det)
        a = a + (h11 * g0 - h01 * g1) / det
        b = b + (h00 * g1 - h01 * g0) / det
    return a, b, centre


def crossing_of_fit(a, b, centre, target=TARGET_BLER):
    return centre + (math.log(target / (1 - target)) - a) / b


def fit_deviance(x, errors, trials):
    """Deviance of the logistic fit and its degrees of freedom."""
    a, b, centre = logistic_fit(x, errors, trials)
    p = 1.0 / (1.0 + np.exp(-(a + b * (np.asarray(x) - centre))))
    k = np.asarray(errors, dtype=float)
    n = np.asarray(trials, dtype=float)
    expected = n * p
    with np.errstate(divide="ignore", invalid="ignore"):
        term = np.where(k > 0, k * np.log(k / expected), 0.0) + np.where(
            n - k > 0, (n - k) * np.log((n - k) / (n - expected)), 0.0)
    return float(2 * term.sum()), len(x) - 2


def paired_gap(x, tables, replicates=4000, seed=1, confidence=0.95):
    """Gap at 1% BLER of fixed against floating point, with a paired bootstrap interval.

    tables[i] holds the counts (neither, float only, fixed only, both) of the
    transmissions at x[i]. Each replicate redraws every point's transmissions
    with their pairing kept and refits both curves. Returns (fixed crossing,
    float crossing, gap, gap low, gap high).
    """
    tables = np.asarray(tables, dtype=np.int64)
    trials = tables.sum(axis=1)
    fixed_errors = tables[:, 2] + tables[:, 3]
    float_errors = tables[:, 1] + tables[:, 3]
    fixed_x = crossing_of_fit(*logistic_fit(x, fixed_errors, trials))
    float_x = crossing_of_fit(*logistic_fit(x, float_errors, trials))

    rng = np.random.default_rng(seed)
    draws = np.stack([rng.multinomial(n, table / n, size=replicates) for n, table in zip(trials, tables)], axis=1)
    boot_fixed = crossing_of_fit(*logistic_fit(x, draws[..., 2] + draws[..., 3], np.broadcast_to(trials, draws.shape[:2])))
    boot_float = crossing_of_fit(*logistic_fit(x, draws[..., 1] + draws[..., 3], np.broadcast_to(trials, draws.shape[:2])))
    gaps = boot_fixed - boot_float
    tail = (1 - confidence) / 2 * 100
    low, high = np.percentile(gaps, [tail, 100 - tail])
    return float(fixed_x), float(float_x), float(fixed_x - float_x), float(low), float(high)


def bracket_crossing(points, floor=1e-6):
    """Es/N0 where a falling curve first drops below 1%, log-linear between the bracketing points."""
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= TARGET_BLER > y1:
            low = math.log(max(y1, floor))
            t = (math.log(y0) - math.log(TARGET_BLER)) / (math.log(y0) - low)
            return x0 + t * (x1 - x0)
    return None


def bracket_bounds(x, errors, trials):
    """Crossing of the lower and upper Clopper-Pearson curves (early and late ends)."""
    lower = [(xi, clopper_pearson(e, n)[0]) for xi, e, n in zip(x, errors, trials)]
    upper = [(xi, clopper_pearson(e, n)[1]) for xi, e, n in zip(x, errors, trials)]
    return bracket_crossing(lower), bracket_crossing(upper)
