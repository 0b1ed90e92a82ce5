#!/usr/bin/env python3
"""Run every SymbiYosys proof and print one row per property."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
PROPERTY = re.compile(r"^\s*(plw_formal_\w+)\s*:\s*\n\s*(assert|cover) property", re.MULTILINE)
FAILED = re.compile(r"(?:failed assertion|unreached cover statement) (?:\S*\.)?(plw_formal_\w+)")
DONE = re.compile(r"DONE \((\w+), rc=\d+\)")


def sections(text):
    """Split a .sby file into its bracketed sections."""
    result = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            result[name] = []
        elif name and line.strip():
            result[name].append(line.strip())
    return result


def for_task(lines, task):
    """Keep the lines that apply to one task, without their task prefix."""
    kept = []
    for line in lines:
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match and " " not in match.group(1).strip() and not line.startswith("read_"):
            if match.group(1) == task:
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def describe(sby, task):
    """Return the engine, depth and harness properties of one task."""
    parts = sections(sby.read_text())
    options = dict(line.split(None, 1) for line in for_task(parts.get("options", []), task))
    engine = " ".join(for_task(parts.get("engines", []), task))
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    if mode == "prove" and engine.startswith("abc pdr"):
        kind = "unbounded (pdr)"
    elif mode == "prove":
        kind = f"k-induction, k = {depth}"
    elif mode == "cover":
        kind = f"reached within {depth} cycles"
    else:
        kind = f"bounded, {depth} cycles"
    wanted = "cover" if mode == "cover" else "assert"
    properties = []
    for name in parts.get("files", []):
        path = (sby.parent / name).resolve()
        if path.parent == HERE:
            properties += [p for p, k in PROPERTY.findall(path.read_text()) if k == wanted]
    return engine, kind, properties


def run(sby, task, out):
    """Run one task and return its status and log text."""
    prefix = out / sby.stem
    command = ["sby", "-f", "--prefix", str(prefix), sby.name]
    if task:
        command.append(task)
    print(f"== formal {sby.stem} {task or ''} started", flush=True)
    completed = subprocess.run(command, cwd=sby.parent, capture_output=True, text=True)
    log = completed.stdout + completed.stderr
    status = DONE.findall(log)
    result = status[-1] if status else "ERROR"
    print(f"== formal {sby.stem} {task or ''} {result}", flush=True)
    workdir = pathlib.Path(f"{prefix}_{task}" if task else prefix)
    workdir.mkdir(parents=True, exist_ok=True)
    (workdir / "run.log").write_text(log)
    return result, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("proofs", nargs="*", help="proof files, all of them by default")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    files = [HERE / p for p in args.proofs] if args.proofs else sorted(HERE.glob("*.sby"))
    jobs = []
    for sby in files:
        tasks = sections(sby.read_text()).get("tasks", [None])
        jobs += [(sby, task) for task in tasks]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {job: pool.submit(run, *job, args.out) for job in jobs}
        results = {job: future.result() for job, future in futures.items()}

    rows = []
    for sby, task in jobs:
        result, log = results[(sby, task)]
        engine, kind, properties = describe(sby, task)
        failed = set(FAILED.findall(log))
        for name in properties:
            if name in failed:
                outcome = "FAIL"
            elif result == "PASS":
                outcome = "PASS"
            elif result == "FAIL":
                outcome = "not failed before the first failure"
            else:
                outcome = result
            rows.append((f"{sby.stem}/{task}" if task else sby.stem, name, engine, kind, outcome))

    header = ("proof", "property", "engine", "depth", "result")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    print()
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    passed = sum(1 for row in rows if row[4] == "PASS")
    failed = len(rows) - passed
    print(f"\n{passed} passed, {failed} failed")
    return 0 if failed == 0 and all(results[job][0] == "PASS" for job in jobs) else 1


if __name__ == "__main__":
    sys.exit(main())
