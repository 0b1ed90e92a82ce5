#!/usr/bin/env python3
"""Run every SymbiYosys proof and print one row per property."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
PROPERTY = re.compile(r"^\s*(plw_formal_\w+)\s*:\s*\n\s*(assert|cover) property", re.MULTILINE)
FAILED = re.compile(r"(?:failed assertion|unreached cover statement) (?:\S*\.)?(plw_formal_\w+)")
DONE = re.compile(r"DONE \((\w+), rc=\d+\)")
MODEL_PROPERTY = re.compile(r"^; yosys-smt2-(assert|cover) \d+ (?:\S*\.)?(plw_formal_\w+)", re.MULTILINE)
LONGEST = ("regs_queue", "skip_ctrl", "list_dec")
TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2", "bitwuzla", "btormc"]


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


def workdir_of(out, sby, task):
    """Give every task its own directory."""
    # Tasks that share a prefix also share one status database, which parallel runs corrupt
    return out / (f"{sby.stem}_{task}" if task else sby.stem)


def describe(sby, task, workdir):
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
    # Keep only the properties in the task's model, where the harness selects them per task
    model = workdir / "model" / "design_smt2.smt2"
    witness_map = workdir / "model" / "design_aiger.ywa"
    if model.exists():
        present = {p for k, p in MODEL_PROPERTY.findall(model.read_text()) if k == wanted}
        properties = [p for p in properties if p in present]
    elif witness_map.exists():
        present = set(re.findall(r"plw_formal_\w+", witness_map.read_text()))
        properties = [p for p in properties if p in present]
    return engine, kind, properties


def run(sby, task, out, limit):
    """Run one task in its own directory and return its status, log and time."""
    workdir = workdir_of(out, sby, task)
    command = ["sby", "-f", "-d", str(workdir), sby.name]
    if task:
        command.append(task)
    name = f"{sby.stem} {task or ''}".rstrip()
    print(f"== formal {name} started", flush=True)
    start = time.monotonic()
    # Run each task in its own process group, so that a time-out also ends its solvers
    process = subprocess.Popen(command, cwd=sby.parent, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=limit)
        status = DONE.findall(log)
        result = status[-1] if status else "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            log, _ = process.communicate(timeout=10)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            log, _ = process.communicate()
        result = "TIMEOUT"
    seconds = time.monotonic() - start
    print(f"== formal {name} {result} after {seconds:.0f} s", flush=True)
    workdir.mkdir(parents=True, exist_ok=True)
    (workdir / "run.log").write_text(log)
    return result, log, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=600, help="seconds allowed per task")
    parser.add_argument("proofs", nargs="*", help="proof files, all of them by default")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    # Fail at once on a missing tool
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing tools: {' '.join(missing)}")
        print("0 passed, 1 failed")
        return 1

    files = [HERE / p for p in args.proofs] if args.proofs else sorted(HERE.glob("*.sby"))
    # Start the longest proofs first
    files.sort(key=lambda path: path.stem not in LONGEST)
    jobs = []
    for sby in files:
        tasks = sections(sby.read_text()).get("tasks", [None])
        jobs += [(sby, task) for task in tasks]

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {job: pool.submit(run, *job, args.out, args.limit) for job in jobs}
        results = {job: future.result() for job, future in futures.items()}
    elapsed = time.monotonic() - start

    rows = []
    for sby, task in jobs:
        result, log, seconds = results[(sby, task)]
        engine, kind, properties = describe(sby, task, workdir_of(args.out, sby, task))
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
            rows.append((f"{sby.stem}/{task}" if task else sby.stem, name, engine, kind,
                         f"{seconds:.0f} s", outcome))
        if not properties:
            rows.append((f"{sby.stem}/{task}" if task else sby.stem, "(no property found)", engine,
                         kind, f"{seconds:.0f} s", "ERROR"))

    header = ("proof", "property", "engine", "depth", "time", "result")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    print()
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    passed = sum(1 for row in rows if row[5] == "PASS")
    failed = len(rows) - passed
    print(f"\n{len(jobs)} tasks in {elapsed:.0f} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and all(results[job][0] == "PASS" for job in jobs) else 1


if __name__ == "__main__":
    sys.exit(main())
