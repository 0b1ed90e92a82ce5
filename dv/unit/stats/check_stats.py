#!/usr/bin/env python3
"""Decoder statistics CI check"""

import argparse
import sys
import time
from multiprocessing import Pool

import stats_common as sc

SEED = 7321
CHUNK = 100

# Noise-only false detections with CRC bits 0 to 7 checked: (A, level, L, trials)
FALSE_CASES = ((12, 1, 8, 3000), (140, 2, 8, 1500), (12, 1, 2, 3000))
FALSE_CRC_BITS = 8

# Fixed-point BLER points: (A, level, L, Es/N0, trials, "high" or "low", measured errors, measured trials).
# The measured counts come from make stats at the same point with another seed.
BLER_CASES = (
    (12, 1, 8, -1.5, 1000, "high", 311, 3000),
    (12, 1, 8, 0.5, 4000, "low", 9, 12000),
    (140, 2, 8, 4.0, 600, "high", 337, 2000),
    (140, 2, 8, 5.5, 2000, "low", 2, 6000),
)


def noise_job(job):
    A, level, L, n, chunk = job
    rng = sc.rng_for(SEED, 11, A, L, chunk)
    return sum(sc.noise_trial(rng, A, level, L, FALSE_CRC_BITS) for _ in range(n))


def bler_job(job):
    A, level, L, esn0, n, chunk = job
    rng = sc.rng_for(SEED, 12, A, L, int(round((esn0 + 20) * 100)), chunk)
    return sum(sc.fixed_trial(rng, A, level, L, esn0) for _ in range(n))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args()
    passed = failed = 0
    start = time.perf_counter()

    with Pool(args.jobs) as pool:
        # Start every chunk at once
        noise = []
        for A, level, L, trials in FALSE_CASES:
            sizes = sc.split(trials, max(1, trials // CHUNK))
            noise.append(pool.map_async(noise_job, [(A, level, L, n, i) for i, n in enumerate(sizes)]))
        bler = []
        for A, level, L, esn0, trials, *_ in BLER_CASES:
            sizes = sc.split(trials, max(1, trials // CHUNK))
            bler.append(pool.map_async(bler_job, [(A, level, L, esn0, n, i) for i, n in enumerate(sizes)]))

        # Check the false-detection law
        for (A, level, L, trials), result in zip(FALSE_CASES, noise):
            hits = sum(result.get())
            low, high = sc.clopper_pearson(hits, trials)
            bound = sc.false_bound(L, 1, FALSE_CRC_BITS)
            ok = low <= bound
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} false detections A={A} AL{level} L={L}, {FALSE_CRC_BITS} CRC bits: "
                  f"{hits}/{trials}, rate {hits / trials:.4f}, 95% [{low:.4f}, {high:.4f}], bound {bound:.4f} "
                  f"({time.perf_counter() - start:.0f} s)", flush=True)

        # Check each BLER point against the measured curve
        for case, result in zip(BLER_CASES, bler):
            A, level, L, esn0, trials, side, ref_errors, ref_trials = case
            errors = sum(result.get())
            if ref_errors is None:
                ok = False
                limit = "no measured point"
            else:
                ref_low, ref_high = sc.clopper_pearson(ref_errors, ref_trials)
                if side == "high":
                    least = sc.fewest_errors(trials, ref_low)
                    ok = errors >= least
                    limit = f"limit at least {least} from measured {ref_errors}/{ref_trials}"
                else:
                    most = sc.most_errors(trials, ref_high)
                    ok = errors <= most
                    limit = f"limit at most {most} from measured {ref_errors}/{ref_trials}"
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} BLER A={A} AL{level} L={L} {esn0:+.2f} dB ({side}): {errors}/{trials}, "
                  f"{limit} ({time.perf_counter() - start:.0f} s)", flush=True)

    print(f"run time {time.perf_counter() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
