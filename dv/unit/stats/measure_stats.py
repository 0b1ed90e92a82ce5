#!/usr/bin/env python3
"""Decoder statistics measurement"""

import argparse
import sys
import time
from collections import defaultdict
from multiprocessing import Pool
from pathlib import Path

import stats_common as sc

# First Es/N0 of each sweep, six points 0.25 dB apart around 1% BLER
SWEEPS = {
    (12, 1): 1.0, (12, 2): 0.25, (12, 4): -0.5, (12, 8): -1.0,
    (140, 1): 5.25, (140, 2): 5.0, (140, 4): 4.5, (140, 8): 4.0,
}
SWEEP_POINTS = 6
SWEEP_STEP = 0.25

# Fixed-point points that the CI check compares against: (A, level, L, Es/N0, trials)
CI_POINTS = ((12, 1, 8, -1.5, 3000), (12, 1, 8, 0.5, 12000), (140, 2, 8, 4.0, 2000), (140, 2, 8, 5.5, 6000))

CHUNK = 50


def text(value):
    return "n/a" if value is None else f"{value:.2f}"


def sweep(A, L):
    first = SWEEPS[(A, L)]
    return [round(first + SWEEP_STEP * i, 3) for i in range(SWEEP_POINTS)]


def run_job(job):
    kind, key, n, seed, chunk = job
    if kind == "bler":
        A, level, L, index, esn0 = key
        rng = sc.rng_for(seed, 1, A, L, index, chunk)
        fixed = floating = 0
        for _ in range(n):
            f, g = sc.trial(rng, A, level, L, esn0)
            fixed += f
            floating += g
        return kind, key, n, (fixed, floating)
    if kind == "ci":
        A, level, L, esn0 = key
        rng = sc.rng_for(seed, 2, A, L, int(round((esn0 + 20) * 100)), chunk)
        return kind, key, n, (sum(sc.fixed_trial(rng, A, level, L, esn0) for _ in range(n)),)
    A, level, L = key
    rng = sc.rng_for(seed, 3, A, L, chunk)
    return kind, key, n, (sum(sc.noise_trial(rng, A, level, L, sc.CRC_BITS) for _ in range(n)),)


def chunks(kind, key, total, seed):
    sizes = sc.split(total, max(1, total // CHUNK))
    return [(kind, key, size, seed, index) for index, size in enumerate(sizes)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=1000, help="transmissions per sweep point")
    parser.add_argument("--noise-trials", type=int, default=10000, help="noise-only decodes per payload, L = 8")
    parser.add_argument("--ci-scale", type=float, default=1.0, help="scale of the CI reference point trials")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--report", type=Path, required=True)
    args = parser.parse_args()

    # Build every job, CI reference points first
    jobs = []
    for A, level in sc.CASES:
        for L in sc.LIST_SIZES:
            for index, esn0 in enumerate(sweep(A, L)):
                jobs += chunks("bler", (A, level, L, index, esn0), args.trials, args.seed)
    for A, level, L, esn0, trials in CI_POINTS:
        jobs += chunks("ci", (A, level, L, esn0), int(trials * args.ci_scale), args.seed)
    for A, level in sc.CASES:
        jobs += chunks("noise", (A, level, 8), args.noise_trials, args.seed)
    jobs.sort(key=lambda job: ("ci", "bler", "noise").index(job[0]))
    expected = defaultdict(int)
    for job in jobs:
        expected[(job[0], job[1])] += job[2]
    print(f"== {len(jobs)} jobs on {args.jobs} processes", flush=True)

    # Run and print each point as it completes
    done = defaultdict(int)
    counts = defaultdict(lambda: None)
    start = time.perf_counter()
    with Pool(args.jobs) as pool:
        for kind, key, n, result in pool.imap_unordered(run_job, jobs):
            slot = (kind, key)
            done[slot] += n
            counts[slot] = tuple(result) if counts[slot] is None else tuple(
                a + b for a, b in zip(counts[slot], result))
            if done[slot] == expected[slot]:
                print(f"  {kind} {key}: {counts[slot]} of {done[slot]} "
                      f"({time.perf_counter() - start:.0f} s)", flush=True)
    elapsed = time.perf_counter() - start

    lines = [f"Decoder statistics, seed {args.seed}, {args.jobs} processes, run time {elapsed:.0f} s",
             f"Soft bits: round({sc.LLR_SCALE:g} y / sigma) clipped to 8 bits, Es/N0 per QPSK symbol",
             "Floating-point reference: CA-SCL, box-plus, exact channel LLRs", ""]
    failed = 0
    shown = 0

    # BLER gap at 1%
    lines.append("BLER at 1%: Es/N0 in dB, range from the 95% Clopper-Pearson bounds of the points")
    for A, level in sc.CASES:
        for L in sc.LIST_SIZES:
            fixed_counts = []
            float_counts = []
            for index, esn0 in enumerate(sweep(A, L)):
                fixed, floating = counts[("bler", (A, level, L, index, esn0))]
                n = expected[("bler", (A, level, L, index, esn0))]
                fixed_counts.append((esn0, fixed, n))
                float_counts.append((esn0, floating, n))
                f_low, f_high = sc.clopper_pearson(fixed, n)
                g_low, g_high = sc.clopper_pearson(floating, n)
                lines.append(f"  A={A} AL{level} L={L} {esn0:5.2f} dB: fixed {fixed}/{n} [{f_low:.4f}, {f_high:.4f}]"
                             f"  float {floating}/{n} [{g_low:.4f}, {g_high:.4f}]")
            fixed_x, fixed_early, fixed_late = sc.crossing_bounds(fixed_counts)
            float_x, float_early, float_late = sc.crossing_bounds(float_counts)
            if None in (fixed_x, float_x):
                verdict = "1% not bracketed, undecided"
                failed += 1
                lines.append(f"  A={A} AL{level} L={L}: fixed {text(fixed_x)}, float {text(float_x)}, {verdict}")
                continue
            gap = fixed_x - float_x
            worst = None if None in (fixed_late, float_early) else fixed_late - float_early
            best = None if None in (fixed_early, float_late) else fixed_early - float_late
            if worst is not None and worst <= sc.GAP_LIMIT_DB:
                verdict = "shown"
                shown += 1
            elif best is not None and best > sc.GAP_LIMIT_DB:
                verdict = "missed"
                failed += 1
            else:
                verdict = ("met by the estimate, not shown at 95%" if gap <= sc.GAP_LIMIT_DB
                           else "missed by the estimate, undecided at 95%")
                failed += 1
            lines.append(f"  A={A} AL{level} L={L}: fixed {fixed_x:.2f} [{text(fixed_early)}, {text(fixed_late)}]"
                         f", float {float_x:.2f} [{text(float_early)}, {text(float_late)}], gap {gap:+.2f} dB"
                         f" [{text(best)}, {text(worst)}], limit {sc.GAP_LIMIT_DB} dB: {verdict}")
    lines.append("")

    # Full CRC false detections
    lines.append("False detections, noise only, 24 CRC bits, one RNTI")
    for A, level in sc.CASES:
        key = ("noise", (A, level, 8))
        hits, = counts[key]
        n = expected[key]
        low, high = sc.clopper_pearson(hits, n)
        bound = sc.false_bound(8, 1, sc.CRC_BITS)
        if high <= bound:
            verdict = "shown"
            shown += 1
        elif low > bound:
            verdict = "missed"
            failed += 1
        else:
            verdict = "not shown"
            failed += 1
        lines.append(f"  A={A} AL{level} L=8: {hits}/{n}, rate {hits / n:.2e}, 95% [{low:.2e}, {high:.2e}],"
                     f" bound {bound:.2e}: {verdict}")
    lines.append("")

    # Reference points of the CI check
    lines.append("Fixed-point reference points of the CI check")
    for A, level, L, esn0, _ in CI_POINTS:
        key = ("ci", (A, level, L, esn0))
        errors, = counts[key]
        n = expected[key]
        low, high = sc.clopper_pearson(errors, n)
        lines.append(f"  A={A} AL{level} L={L} {esn0:5.2f} dB: {errors}/{n} [{low:.5f}, {high:.5f}]")
    lines.append("")
    lines.append(f"{shown} passed, {failed} failed")

    args.report.parent.mkdir(parents=True, exist_ok=True)
    args.report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
