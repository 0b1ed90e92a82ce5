#!/usr/bin/env python3
"""Decoder BLER and false-detection measurement with the reference model."""

import argparse
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from plw_model import stats  # noqa: E402

TARGET_BLER = 0.01
GAP_LIMIT_DB = 0.25
WAKE_DECODE_LIMIT = 1.3


def _bler_chunk(job):
    A, level, L, ebn0, trials, seed, kind, exact = job
    return stats.bler(A, level, L, ebn0, trials, np.random.default_rng(seed), kind=kind, exact=exact).errors


def _false_chunk(job):
    A, level, L, trials, seed, crc_bits = job
    return stats.false_detection(A, level, L, trials, np.random.default_rng(seed), crc_bits=crc_bits).errors


def _wake_job(job):
    budget, windows, ebn0, seed = job
    return stats.wake_up_steady(np.random.default_rng(seed * 13 + 5), windows, ebn0, budget=budget)


def _split(total, chunks):
    return [total // chunks + (1 if i < total % chunks else 0) for i in range(chunks)]


def crossing(points):
    """Eb/N0 where the BLER curve crosses 1%, log-linear between bracketing points."""
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= TARGET_BLER > y1 and y1 > 0:
            t = (np.log(y0) - np.log(TARGET_BLER)) / (np.log(y0) - np.log(y1))
            return x0 + t * (x1 - x0)
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default="12:1@5:8:0.5,140:2@2:4.5:0.5",
                        help="A:level@first:last:step of Eb/N0 in dB, comma separated")
    parser.add_argument("--list-size", type=int, default=8)
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--false-trials", type=int, default=4000)
    parser.add_argument("--false-crc-bits", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--exact", action="store_true", help="box-plus instead of min-sum in the float decoder")
    parser.add_argument("--wake-windows", type=int, default=400)
    parser.add_argument("--wake-ebn0", type=float, default=4.0)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    cases = []
    sweeps = {}
    for item in args.cases.split(","):
        code, sweep = item.split("@")
        A, level = (int(v) for v in code.split(":"))
        first, last, step = (float(v) for v in sweep.split(":"))
        cases.append((A, level))
        sweeps[(A, level)] = list(np.arange(first, last + step / 2, step))
    L = args.list_size
    failures = 0
    start = time.perf_counter()
    with Pool(args.jobs) as pool:
        for A, level in cases:
            points = sweeps[(A, level)]
            curves = {}
            for kind in ("fixed", "float"):
                curve = []
                for index, ebn0 in enumerate(points):
                    began = time.perf_counter()
                    jobs = [(A, level, L, ebn0, n, args.seed * 1000003 + 7919 * index + 104729 * chunk
                             + (0 if kind == "fixed" else 17), kind, args.exact)
                            for chunk, n in enumerate(_split(args.trials, args.jobs))]
                    errors = sum(pool.map(_bler_chunk, jobs))
                    count = stats.Count(errors, args.trials)
                    low, high = count.bounds()
                    print(f"A={A} AL{level} L={L} {kind:5s} Eb/N0 {ebn0:5.2f} dB: {errors}/{args.trials} "
                          f"BLER {count.rate:.4f} [{low:.4f}, {high:.4f}] ({time.perf_counter() - began:.0f} s)",
                          flush=True)
                    curve.append((ebn0, count.rate))
                curves[kind] = crossing(curve)
            fixed, floating = curves["fixed"], curves["float"]
            if fixed is None or floating is None:
                failures += 1
                print(f"A={A} AL{level}: 1% BLER not bracketed by the points, gap undecided")
            else:
                gap = fixed - floating
                verdict = "met" if gap <= GAP_LIMIT_DB else "missed"
                failures += verdict == "missed"
                print(f"A={A} AL{level}: 1% BLER at {fixed:.2f} dB fixed, {floating:.2f} dB float, "
                      f"gap {gap:.2f} dB, limit {GAP_LIMIT_DB} dB {verdict}")

        for A, level in cases:
            jobs = [(A, level, L, n, args.seed * 7 + 31 * chunk + A, args.false_crc_bits)
                    for chunk, n in enumerate(_split(args.false_trials, args.jobs))]
            hits = sum(pool.map(_false_chunk, jobs))
            count = stats.Count(hits, args.false_trials)
            low, high = count.bounds()
            bound = stats.false_detection_bound(L, 1, args.false_crc_bits)
            verdict = "met" if high <= bound else ("undecided" if low <= bound else "missed")
            failures += verdict != "met"
            print(f"A={A} AL{level} L={L} noise, {args.false_crc_bits} CRC bits: {hits}/{args.false_trials} "
                  f"rate {count.rate:.2e} [{low:.2e}, {high:.2e}], bound {bound:.2e} {verdict}")

        jobs = [(budget, args.wake_windows, args.wake_ebn0, args.seed) for budget in (1, 0)]
        (limited, limited_misses), (full, full_misses) = pool.map(_wake_job, jobs)
    for name, decodes, misses in (("budget 1", limited, limited_misses), ("full search", full, full_misses)):
        low, high = misses.bounds()
        print(f"wake-up steady pattern, {name}, Eb/N0 {args.wake_ebn0} dB: {decodes:.3f} decodes per occasion, "
              f"{misses.errors}/{misses.trials} windows missed [{low:.4f}, {high:.4f}]")
    within = limited <= WAKE_DECODE_LIMIT
    overlap = limited_misses.bounds()[0] <= full_misses.bounds()[1] and \
        full_misses.bounds()[0] <= limited_misses.bounds()[1]
    print(f"wake-up: {limited:.3f} decodes per occasion, limit {WAKE_DECODE_LIMIT} {'met' if within else 'missed'}; "
          f"miss rates {'overlap' if overlap else 'differ'}")
    failures += (not within) + (not overlap)

    print(f"measurement took {time.perf_counter() - start:.0f} s")
    print(f"{len(cases) * 2 + 2 - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
