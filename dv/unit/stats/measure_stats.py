#!/usr/bin/env python3
"""Decoder statistics measurement"""

import argparse
import json
import math
import sys
import time
from collections import defaultdict
from multiprocessing import Pool
from pathlib import Path

import stats_common as sc

from plw_model import stats

# Es/N0 sweep of each (A, level, L): first point, five points 0.25 dB apart around 1% BLER
SWEEPS = {
    (12, 1, 1): 1.5, (12, 1, 2): 0.25, (12, 1, 4): -0.25, (12, 1, 8): -0.75,
    (140, 2, 1): 5.5, (140, 2, 2): 5.0, (140, 2, 4): 4.5, (140, 2, 8): 4.5,
    (12, 16, 1): -11.25, (12, 16, 2): -12.25, (12, 16, 4): -12.75, (12, 16, 8): -13.25,
    (140, 16, 1): -5.25, (140, 16, 2): -5.75, (140, 16, 4): -6.0, (140, 16, 8): -6.25,
}
SWEEP_POINTS = 5
SWEEP_STEP = 0.25
BLER_CHUNK = 2000

# Noise-only runs: (A, level, L, RNTIs, decodes at --noise-scale 1)
NOISE_RUNS = (
    (12, 1, 8, 1, 40_000_000),
    (140, 2, 8, 1, 7_700_000),
    (12, 1, 1, 1, 60_000_000),
    (12, 1, 2, 1, 40_000_000),
    (12, 1, 4, 1, 30_000_000),
    (12, 1, 8, 2, 20_000_000),
    (12, 1, 8, 8, 8_000_000),
)
NOISE_CHUNK = {1: 2_000_000, 2: 1_000_000, 4: 500_000, 8: 400_000}
NOISE_BATCH = 20_000

# Wake-up: the 2_6 DCI on AL4 m = 1 of set 0 of the top-level wake-up configuration
WAKE_SNRS = (-4.6, -5.5)
WAKE_PLACEMENT = (0, 2, 1)
WAKE_CHUNK = 1000

# Fixed-point points that the CI check compares against: (A, level, L, Es/N0, trials)
CI_POINTS = ((12, 1, 8, -1.5, 6000), (12, 1, 8, 0.5, 24000), (140, 2, 8, 4.0, 4000), (140, 2, 8, 5.5, 12000),
             (140, 16, 8, -6.5, 4000), (140, 16, 8, -5.5, 12000))

# Payloads and transmissions per point of each BLER part
BLER_PARTS = {"bler": (sc.CASES, 40000), "al16": (sc.REPETITION_CASES, 40000)}


def sweep(A, level, L):
    first = SWEEPS[(A, level, L)]
    return [round(first + SWEEP_STEP * i, 3) for i in range(SWEEP_POINTS)]


def wake_setup():
    sys.path.insert(0, str(sc.ROOT / "dv" / "tests" / "cases"))
    sys.path.insert(0, str(sc.ROOT / "dv" / "top"))
    from wake_modes import PS_RNTI, config
    return config(), PS_RNTI


def run_job(job):
    kind, key, n, seed, chunk = job
    start = time.perf_counter()
    cpu_start = time.process_time()
    if kind == "bler":
        A, level, L, esn0 = key
        rng = sc.point_rng(seed, 1, A, level, L, esn0, chunk)
        fixed, floating = stats.bler_batch(sc.channel(A, level), L, esn0, n, rng)
        result = [int((~fixed & ~floating).sum()), int((~fixed & floating).sum()),
                  int((fixed & ~floating).sum()), int((fixed & floating).sum())]
    elif kind == "ci":
        A, level, L, esn0 = key
        rng = sc.point_rng(seed, 2, A, level, L, esn0, chunk)
        fixed, _ = stats.bler_batch(sc.channel(A, level), L, esn0, n, rng, floating=False)
        result = [int(fixed.sum())]
    elif kind == "noise":
        A, level, L, rntis = key
        rng = sc.rng_for(seed, 3, A, L, rntis, chunk)
        hits = 0
        for size in sc.split(n, NOISE_BATCH):
            hits += stats.noise_batch(sc.channel(A, level), L, rntis, size, rng)
        result = [hits]
    else:
        esn0, = key
        rng = sc.rng_for(seed, 4, int(round((esn0 + 20) * 100)), chunk)
        cfg, ps_rnti = wake_setup()
        wake, full, pairs = stats.wake_steady(cfg, WAKE_PLACEMENT, ps_rnti, n, esn0, rng,
                                              first_window=chunk * WAKE_CHUNK)
        decodes = [d for _, _, d in pairs]
        result = [wake.misses, full.misses, sum(1 for w, f, _ in pairs if w and not f),
                  sum(1 for w, f, _ in pairs if f and not w), wake.decodes, sum(d * d for d in decodes),
                  full.decodes, wake.false_decisions, full.false_decisions]
    return kind, key, n, result, time.perf_counter() - start, time.process_time() - cpu_start


def chunks(kind, key, total, size, seed):
    return [(kind, key, n, seed, index) for index, n in enumerate(sc.split(total, size))]


def build_jobs(args):
    jobs = []
    parts = set(args.parts.split(","))
    if "ci" in parts:
        for A, level, L, esn0, trials in CI_POINTS:
            jobs += chunks("ci", (A, level, L, esn0), trials, BLER_CHUNK, args.seed)
    for part, (cases, trials) in BLER_PARTS.items():
        if part not in parts:
            continue
        for A, level in cases:
            for L in sc.LIST_SIZES:
                for esn0 in sweep(A, level, L):
                    jobs += chunks("bler", (A, level, L, esn0), args.trials or trials, BLER_CHUNK, args.seed)
    if "wake" in parts:
        for esn0 in WAKE_SNRS:
            jobs += chunks("wake", (esn0,), args.windows, WAKE_CHUNK, args.seed)
    if "noise" in parts:
        for A, level, L, rntis, decodes in args.noise_runs or NOISE_RUNS:
            total = int(decodes * args.noise_scale)
            jobs += chunks("noise", (A, level, L, rntis), total, NOISE_CHUNK[L], args.seed)
    return jobs


# Report
def bler_lines(counts, expected):
    lines = ["Block error rate at 1%, Es/N0 in dB. Crossing from a logistic fit of each curve over its",
             "five points; gap interval from a paired bootstrap (4,000 replicates, 2.5% and 97.5%",
             "percentiles). The bracket range is where the lower and upper Clopper-Pearson curves cross 1%,",
             "and the bracket gap is the widest difference of the two ranges."]
    verdicts = []
    for A, level in sc.CASES + sc.REPETITION_CASES:
        E = 108 * level
        K, N, mode = stats.polar.code_params(A, E)
        measured = [L for L in sc.LIST_SIZES
                    if all(("bler", (A, level, L, esn0)) in expected for esn0 in sweep(A, level, L))]
        if measured:
            lines.append(f"  A={A}: AL{level}, E={E}, K={K}, N={N}, {mode}")
        for L in measured:
            x = sweep(A, level, L)
            keys = [("bler", (A, level, L, esn0)) for esn0 in x]
            if any(counts.get(k) is None or counts[k][0] != expected[k] for k in keys):
                lines.append(f"  A={A} AL{level} L={L}: incomplete")
                verdicts.append(False)
                continue
            tables = [counts[k][1] for k in keys]
            for esn0, table in zip(x, tables):
                n = sum(table)
                fixed, floating = table[2] + table[3], table[1] + table[3]
                f_low, f_high = sc.clopper_pearson(fixed, n)
                g_low, g_high = sc.clopper_pearson(floating, n)
                lines.append(f"  A={A} AL{level} L={L} {esn0:5.2f} dB: fixed {fixed}/{n} [{f_low:.5f}, {f_high:.5f}]"
                             f"  float {floating}/{n} [{g_low:.5f}, {g_high:.5f}]"
                             f"  fixed only {table[2]}, float only {table[1]}")
            fixed_x, float_x, gap, low, high = sc.paired_gap(x, tables)
            n = [sum(t) for t in tables]
            fixed_dev = sc.fit_deviance(x, [t[2] + t[3] for t in tables], n)
            float_dev = sc.fit_deviance(x, [t[1] + t[3] for t in tables], n)
            fixed_range = sc.bracket_bounds(x, [t[2] + t[3] for t in tables], n)
            float_range = sc.bracket_bounds(x, [t[1] + t[3] for t in tables], n)
            bracket = (None if None in (fixed_range[0], float_range[1]) else fixed_range[0] - float_range[1],
                       None if None in (fixed_range[1], float_range[0]) else fixed_range[1] - float_range[0])
            ok = -sc.GAP_LIMIT_DB <= low and high <= sc.GAP_LIMIT_DB
            verdicts.append(ok)
            verdict = "shown" if ok else ("missed" if low > sc.GAP_LIMIT_DB else "not shown")

            def text(value):
                return "open" if value is None else f"{value:.2f}"

            lines.append(f"  A={A} AL{level} L={L}: fixed {fixed_x:.3f} (bracket {text(fixed_range[0])} to "
                         f"{text(fixed_range[1])}, deviance {fixed_dev[0]:.1f} on {fixed_dev[1]}), float "
                         f"{float_x:.3f} (bracket {text(float_range[0])} to {text(float_range[1])}, deviance "
                         f"{float_dev[0]:.1f} on {float_dev[1]}), gap {gap:+.3f} dB, 95% [{low:+.3f}, {high:+.3f}],"
                         f" bracket gap {text(bracket[0])} to {text(bracket[1])}, limit {sc.GAP_LIMIT_DB} dB: {verdict}")
    return lines, verdicts


def noise_lines(counts, expected):
    lines = ["False detections on noise-only candidates, 24 CRC bits",
             "  one-sided 95% upper bound shows the law; the two-sided interval tests it"]
    verdicts = []
    for A, level, L, rntis, _ in NOISE_RUNS:
        key = ("noise", (A, level, L, rntis))
        if key not in expected:
            continue
        if counts.get(key) is None or counts[key][0] != expected[key]:
            done = counts[key][0] if counts.get(key) else 0
            lines.append(f"  A={A} AL{level} L={L} RNTIs={rntis}: incomplete ({done} of {expected[key]})")
            verdicts.append(False)
            continue
        n = counts[key][0]
        hits, = counts[key][1]
        low, high = sc.clopper_pearson(hits, n)
        upper = sc.upper_one_sided(hits, n)
        bound = sc.false_bound(L, rntis)
        if upper <= bound:
            verdict = "shown"
        elif low > bound:
            verdict = "above the law"
        else:
            verdict = "consistent with the law, not shown"
        verdicts.append(upper <= bound)
        lines.append(f"  A={A} AL{level} L={L} RNTIs={rntis}: {hits}/{n}, rate {hits / n:.3e}, 95% [{low:.3e}, "
                     f"{high:.3e}], one-sided upper {upper:.3e}, law {bound:.3e}: {verdict}")
    return lines, verdicts


def wake_lines(counts, expected):
    lines = ["Wake-up, steady pattern: wake-up mode against full search on the same occasions",
             "  difference tested with an exact two-sided McNemar test at 5%"]
    verdicts = []
    for esn0 in WAKE_SNRS:
        key = ("wake", (esn0,))
        if key not in expected:
            continue
        if counts.get(key) is None or counts[key][0] != expected[key]:
            lines.append(f"  {esn0:+.2f} dB: incomplete")
            verdicts.append(False)
            continue
        n = counts[key][0]
        wake, full, wake_only, full_only, decodes, squares, full_decodes, wake_false, full_false = counts[key][1]
        mean = decodes / n
        spread = math.sqrt(max(squares / n - mean * mean, 0.0))
        mean_high = mean + 1.645 * spread / math.sqrt(n)
        p = stats.mcnemar(wake_only, full_only)
        w_low, w_high = sc.clopper_pearson(wake, n)
        f_low, f_high = sc.clopper_pearson(full, n)
        ok = p >= 0.05 and mean_high <= 1.3
        verdicts.append(p >= 0.05)
        lines.append(f"  {esn0:+.2f} dB, {n} windows: wake misses {wake} ({wake / n:.4f}, 95% [{w_low:.4f}, "
                     f"{w_high:.4f}]), full-search misses {full} ({full / n:.4f}, 95% [{f_low:.4f}, {f_high:.4f}]),"
                     f" wake only {wake_only}, full only {full_only}, McNemar p = {p:.3f}; decodes per occasion "
                     f"{mean:.4f} (one-sided 95% upper {mean_high:.4f}), full search {full_decodes / n:.2f}; false "
                     f"decisions wake {wake_false}, full {full_false}: {'met' if ok else 'not met'}")
    return lines, verdicts


def ci_lines(counts, expected):
    lines = ["Fixed-point reference points of the CI check"]
    for A, level, L, esn0, _ in CI_POINTS:
        key = ("ci", (A, level, L, esn0))
        if key not in expected:
            continue
        if counts.get(key) is None or counts[key][0] != expected[key]:
            lines.append(f"  A={A} AL{level} L={L} {esn0:5.2f} dB: incomplete")
            continue
        errors, = counts[key][1]
        n = counts[key][0]
        low, high = sc.clopper_pearson(errors, n)
        lines.append(f"  A={A} AL{level} L={L} {esn0:5.2f} dB: {errors}/{n} [{low:.5f}, {high:.5f}]")
    return lines


def report(counts, expected, header):
    lines = list(header)
    verdicts = []
    for part in (bler_lines, noise_lines, wake_lines):
        part_lines, part_verdicts = part(counts, expected)
        if len(part_lines) > 2:
            lines += [""] + part_lines
            verdicts += part_verdicts
    lines += [""] + ci_lines(counts, expected)
    passed = sum(verdicts)
    lines += ["", f"{passed} passed, {len(verdicts) - passed} failed"]
    return lines, len(verdicts) - passed


def noise_run(text):
    fields = [int(field) for field in text.split(",")]
    if len(fields) != 5:
        raise argparse.ArgumentTypeError("expected A,level,L,RNTIs,decodes")
    return tuple(fields)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, help="transmissions per sweep point in place of the configured counts")
    parser.add_argument("--noise-scale", type=float, default=1.0, help="scale of the noise-only decode counts")
    parser.add_argument("--windows", type=int, default=20000, help="wake-up windows per Es/N0")
    parser.add_argument("--noise-run", dest="noise_runs", action="append", type=noise_run,
                        help="A,level,L,RNTIs,decodes of a noise-only run in place of the default set (repeatable)")
    parser.add_argument("--parts", default="ci,bler,al16,wake,noise",
                        help="comma list of ci, bler, al16, wake, noise")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--report", type=Path, required=True)
    parser.add_argument("--results", type=Path, help="job results, one JSON line each (default next to report)")
    parser.add_argument("--from-results", action="store_true", help="write the report from the results file only")
    args = parser.parse_args()
    results_path = args.results or args.report.with_name("results.jsonl")

    jobs = build_jobs(args)
    expected = defaultdict(int)
    for job in jobs:
        expected[(job[0], tuple(job[1]))] += job[2]
    counts = {}
    elapsed = 0.0
    job_time = 0.0
    cpu = 0.0

    def add(kind, key, n, result):
        slot = (kind, tuple(key))
        old = counts.get(slot)
        counts[slot] = (n, list(result)) if old is None else (old[0] + n, [a + b for a, b in zip(old[1], result)])

    if args.from_results:
        # Report from a finished or partial run, for the same options
        for line in results_path.read_text().splitlines():
            entry = json.loads(line)
            if entry["seed"] == args.seed and (entry["kind"], tuple(entry["key"])) in expected:
                add(entry["kind"], entry["key"], entry["n"], entry["result"])
                job_time += entry["seconds"]
                cpu = None if cpu is None or "cpu" not in entry else cpu + entry["cpu"]
        cpu_text = "CPU time not recorded" if cpu is None else f"{cpu:.0f} CPU seconds"
        header = [f"Decoder statistics from {results_path.name}, seed {args.seed}, {job_time:.0f} s of job time, "
                  f"{cpu_text}"]
    else:
        print(f"== {len(jobs)} jobs on {args.jobs} processes", flush=True)
        results_path.parent.mkdir(parents=True, exist_ok=True)
        done = defaultdict(int)
        start = time.perf_counter()
        with Pool(args.jobs) as pool, results_path.open("w") as log:
            for kind, key, n, result, seconds, cpu_seconds in pool.imap_unordered(run_job, jobs):
                job_time += seconds
                cpu += cpu_seconds
                log.write(json.dumps(dict(kind=kind, key=list(key), n=n, result=result, seconds=seconds,
                                          cpu=cpu_seconds, seed=args.seed)) + "\n")
                log.flush()
                add(kind, key, n, result)
                slot = (kind, tuple(key))
                done[slot] += n
                if done[slot] == expected[slot]:
                    print(f"  {kind} {key}: {counts[slot][1]} of {done[slot]} "
                          f"({time.perf_counter() - start:.0f} s)", flush=True)
        elapsed = time.perf_counter() - start
        header = [f"Decoder statistics, seed {args.seed}, {args.jobs} processes, run time {elapsed:.0f} s, "
                  f"{job_time:.0f} s of job time, {cpu:.0f} CPU seconds"]
    header += [f"Soft bits round({stats.DEFAULT_SCALE:g} y / sigma) clipped to 8 bits, Es/N0 per QPSK symbol",
               "Floating-point reference: CA-SCL, box-plus, exact channel LLRs, compiled decoder"]

    lines, failed = report(counts, expected, header)
    args.report.parent.mkdir(parents=True, exist_ok=True)
    args.report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
