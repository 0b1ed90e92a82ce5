#!/usr/bin/env python3
"""Merge the coverage data of the test runs and report RTL line, branch and cover point coverage."""
import argparse
import collections
import glob
import os
import subprocess
import sys

KINDS = ("line", "branch")


def fail(message):
    print(f"coverage: {message}")
    print("coverage FAILED")
    sys.exit(1)


def pick_inputs(data_dir, tests, sources):
    """Newest data of every test, written after the last change of any source file."""
    newest_source = max(os.path.getmtime(path) for path in sources)
    inputs = []
    for test in tests:
        runs = glob.glob(os.path.join(data_dir, f"{test}.*"))
        fresh = [path for path in runs if os.path.getmtime(path) >= newest_source]
        if not fresh:
            state = "only data older than the sources" if runs else "no data"
            fail(f"{test} left {state} in {data_dir}; run make test first")
        if not all(os.path.getsize(path) for path in fresh):
            fail(f"{test} left an empty data file; its run did not finish")
        stale = len(runs) - len(fresh)
        print(f"{test}: {len(fresh)} data file(s)" + (f", {stale} stale skipped" if stale else ""))
        inputs.extend(sorted(fresh))
    return inputs


def run_tool(arguments, log):
    with open(log, "w") as handle:
        result = subprocess.run(arguments, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(open(log).read())
        fail(f"{arguments[0]} {arguments[1]} exited with {result.returncode}")


def read_points(path):
    """Coverage points of a SystemC::Coverage-3 file as (fields, count)."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or "' " not in text:
                fail(f"{path}:{number}: cannot parse '{text[:60]}'")
            key, count = text[3:].rsplit("' ", 1)
            try:
                fields = dict(part.split("\x02", 1) for part in key.split("\x01") if part)
                points.append((fields, int(count)))
            except ValueError:
                fail(f"{path}:{number}: cannot parse '{text[:60]}'")
    return points


def listed_lines(path):
    """Numbered lines of a list file, without blank and comment lines."""
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text


def read_exclusions(path):
    """Lines of 'file first[-last] kind reason', and of 'file - none reason' for a file that has
    no coverage point at all."""
    exclusions = []
    no_points = {}
    for number, text in listed_lines(path):
        parts = text.split(None, 3)
        if len(parts) < 4 or parts[2] not in KINDS + ("all", "none"):
            fail(f"{path}:{number}: expected 'file lines kind reason'")
        if parts[2] == "none":
            if parts[1] != "-":
                fail(f"{path}:{number}: a file without points takes '-' for its lines")
            no_points[parts[0]] = f"{path}:{number}"
            continue
        first, _, last = parts[1].partition("-")
        exclusions.append({"file": parts[0], "first": int(first), "last": int(last or first),
                           "kind": parts[2], "reason": parts[3], "where": f"{path}:{number}",
                           "used": 0})
    return exclusions, no_points


def read_known_gaps(path):
    gaps = {}
    for number, text in listed_lines(path):
        parts = text.split(None, 1)
        if len(parts) < 2:
            fail(f"{path}:{number}: a known gap needs a reason")
        gaps[parts[0]] = parts[1]
    return gaps


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_coverage(points, exclusions, no_points, sources, minimum, out):
    """Per-file and total line and branch coverage of rtl/, a point hit in any instance."""
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind not in KINDS or not name.startswith("rtl/"):
            continue
        key = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    if not merged:
        fail("no line or branch points of rtl/ in the data")

    # Fail on a file of the list that left no point, unless it is listed as having none
    with_points = {key[0] for key in merged}
    missing = [name for name in sources if name not in with_points and name not in no_points]
    if missing:
        fail(f"no coverage points at all in {', '.join(missing)}")
    stale = [where for name, where in no_points.items() if name in with_points]
    unknown = [where for name, where in no_points.items() if name not in sources]
    if stale or unknown:
        fail(f"files listed without points that have points or are not in the file list: "
             f"{', '.join(stale + unknown)}")
    print(f"{len(sources) - len(no_points)} of {len(sources)} listed RTL files have coverage "
          f"points, and the other {len(no_points)} are listed as having none")

    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    uncovered = []
    for (name, line, column, kind, comment), count in sorted(merged.items()):
        rule = next((e for e in exclusions if e["file"] == name and e["first"] <= line <= e["last"]
                     and e["kind"] in (kind, "all")), None)
        if rule:
            rule["used"] += 1
            table[name]["excluded"] += 1
            continue
        table[name][kind][1] += 1
        if count:
            table[name][kind][0] += 1
        else:
            uncovered.append(f"{name}:{line}:{column} {kind} {comment}")

    unused = [e["where"] for e in exclusions if not e["used"]]
    if unused:
        fail(f"exclusions that match no coverage point: {', '.join(unused)}")

    print()
    print(f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>8}")
    totals = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for name in sorted(table, key=lambda n: min(percent(*table[n]["line"]),
                                                 percent(*table[n]["branch"]))):
        row = table[name]
        cells = []
        for kind in KINDS:
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%")
        totals["excluded"] += row["excluded"]
        print(f"{os.path.basename(name):34} {cells[0]:>15} {cells[1]:>15} {row['excluded']:>8}")
    line_total = percent(*totals["line"])
    branch_total = percent(*totals["branch"])
    print(f"{'total':34} {totals['line'][0]:>5}/{totals['line'][1]:<5} {line_total:5.1f}% "
          f"{totals['branch'][0]:>5}/{totals['branch'][1]:<5} {branch_total:5.1f}% "
          f"{totals['excluded']:>8}")

    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    print(f"{len(uncovered)} uncovered points listed in {os.path.join(out, 'uncovered.txt')}")

    ok = True
    for kind, value in (("line", line_total), ("branch", branch_total)):
        if value < minimum:
            print(f"coverage: {kind} coverage {value:.1f}% is below {minimum}%")
            ok = False
    return ok


def cover_points(points, gaps):
    """Bins of every covergroup; an unhit bin fails unless it is a known gap."""
    bins = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") != "covergroup" or fields.get("bin_type") in ("ignore", "illegal"):
            continue
        name = fields.get("h", "")
        bins[name] = bins.get(name, 0) + count
    if not bins:
        fail("no covergroup bins in the data")

    groups = collections.OrderedDict()
    for name, count in bins.items():
        point, _, bin_name = name.rpartition(".")
        groups.setdefault(point, []).append((bin_name, count))

    print()
    print(f"{'cover point':48} {'bins hit':>10}")
    ok = True
    for point, entries in groups.items():
        hit = sum(1 for _, count in entries if count)
        print(f"{point:48} {hit:>4}/{len(entries):<4}")
        for bin_name, count in entries:
            full = f"{point}.{bin_name}"
            if count:
                continue
            if full in gaps:
                print(f"    {bin_name}: known gap, {gaps[full]}")
            else:
                print(f"    {bin_name}: not hit")
                ok = False
    for full in gaps:
        if full not in bins:
            print(f"coverage: known gap {full} names no bin")
            ok = False
        elif bins[full]:
            print(f"note: known gap {full} is now hit; take it off the list")
    total = len(bins)
    hit = sum(1 for count in bins.values() if count)
    print(f"{'total':48} {hit:>4}/{total:<4}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data-dir", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--sources", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-gaps", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    # Merge the newest data of every test
    print("== coverage: merge the data of every test run")
    os.makedirs(args.out, exist_ok=True)
    inputs = pick_inputs(args.data_dir, args.tests, args.sources)
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    run_tool(["verilator_coverage", "--write", merged] + inputs, os.path.join(args.out, "merge.log"))
    run_tool(["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"), merged],
             os.path.join(args.out, "annotate.log"))
    if not os.path.exists(merged):
        fail(f"verilator_coverage wrote no {merged}")

    # Report from the merged database
    print("== coverage: RTL lines and branches")
    points = read_points(merged)
    exclusions, no_points = read_exclusions(args.exclusions)
    code_ok = code_coverage(points, exclusions, no_points, args.sources, args.minimum, args.out)
    print("== coverage: cover points")
    bins_ok = cover_points(points, read_known_gaps(args.known_gaps))
    if not (code_ok and bins_ok):
        print("coverage FAILED")
        sys.exit(1)
    print("coverage passed")


if __name__ == "__main__":
    main()
