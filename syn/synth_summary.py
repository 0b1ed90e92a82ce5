#!/usr/bin/env python3
# Top and unit synthesis summary

import argparse
import re
import sys
from pathlib import Path

FLOP_PATTERN = re.compile(r"^(DFF|ASYNC_DFF|DHL|DLL)")


def read_cells(stat_file):
    total = None
    flops = 0
    for line in stat_file.read_text().splitlines():
        match = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if match:
            total = int(match.group(1))
            continue
        match = re.match(r"^\s+(\d+)\s+\S+\s+(\S+_ASAP7_\S+)$", line)
        if match and FLOP_PATTERN.match(match.group(2)):
            flops += int(match.group(1))
    if total is None:
        raise ValueError(f"no cell count in {stat_file}")
    return total, flops


def read_top_cells(stat_file):
    total = None
    area = None
    flops = 0
    macros = {}
    for line in stat_file.read_text().splitlines():
        # Count only the totals of a hierarchical netlist, which follow its per-module lists
        if line.strip() == "=== design hierarchy ===":
            flops = 0
            macros = {}
            continue
        match = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if match:
            total = int(match.group(1))
            continue
        match = re.match(r"^\s+Chip area for (?:top )?module '\\?\S+': ([\d.]+)", line)
        if match:
            area = float(match.group(1))
            continue
        match = re.match(r"^\s+(\d+)\s+([\d.]+(?:[eE][+-]?\d+)?)\s+(\S+)$", line)
        if not match:
            continue
        count, cell_area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        if FLOP_PATTERN.match(cell):
            flops += count
        elif cell.startswith("fake"):
            macros[cell] = (count, cell_area)
    if total is None or area is None:
        raise ValueError(f"no cell count or area in {stat_file}")
    return total, flops, macros, area


def read_unclocked(check_file):
    text = check_file.read_text()
    match = re.search(r"There (?:is|are) (\d+) unclocked", text)
    return int(match.group(1)) if match else 0


def read_check(check_file):
    match = re.search(r"Found and reported (\d+) problems", check_file.read_text())
    if not match:
        raise ValueError(f"no check result in {check_file}")
    return int(match.group(1))


def read_path(report_file):
    """Return the path with the least slack, because the report gives one path per group"""
    text = report_file.read_text()
    paths = []
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]:
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not (start and end and slack):
            raise ValueError(f"incomplete path in {report_file}")
        paths.append((float(slack.group(1)), start.group(1), end.group(1)))
    if not paths:
        raise ValueError(f"no complete path in {report_file}")
    return min(paths)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--period", required=True)
    parser.add_argument("--top", help="directory of the whole-design run")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    errors = []
    top_lines = []
    if args.top:
        top_dir = Path(args.top)
        try:
            if not (top_dir / "done").exists():
                raise ValueError(f"synthesis or timing did not finish, see {top_dir}")
            cells, flops, macros, area = read_top_cells(top_dir / "stat.txt")
            problems = read_check(top_dir / "check.txt")
            unclocked = read_unclocked(top_dir / "check_setup.rpt")
            seconds = (top_dir / "synth_seconds.txt").read_text().strip()
            paths = {name: read_path(top_dir / f"{name}.rpt")
                     for name in ("timing", "internal", "input", "output")}
        except (OSError, ValueError) as error:
            errors.append(f"plw_top: {error}")
        else:
            macro_area = sum(cell_area for _, cell_area in macros.values())
            top_lines.append(f"plw_top: {cells} cells, {flops} flops, area {area:.1f} um2 "
                             f"({macro_area:.1f} um2 in macros), synthesis {seconds} s")
            for cell, (count, cell_area) in sorted(macros.items()):
                top_lines.append(f"plw_top macro: {count} x {cell}, {cell_area:.1f} um2 in all")
            labels = {"timing": "worst path", "internal": "register to register",
                      "input": "from an input", "output": "to an output"}
            for name, (slack, start, end) in paths.items():
                top_lines.append(f"plw_top {labels[name]}: slack {slack} ps, {start} to {end}")
            if problems:
                errors.append(f"plw_top: {problems} netlist check problems")
            if unclocked:
                errors.append(f"plw_top: {unclocked} register pins without a clock")
            if min(slack for slack, _, _ in paths.values()) < 0:
                errors.append("plw_top: negative setup slack")
    for unit in args.units:
        unit_dir = Path(args.dir) / unit

        # Check the unit finished
        if not (unit_dir / "done").exists():
            errors.append(f"{unit}: synthesis or timing did not finish, see {unit_dir}")
            continue

        # Collect the figures
        try:
            cells, flops = read_cells(unit_dir / "stat.txt")
            slack, start, end = read_path(unit_dir / "timing.rpt")
            internal_slack, internal_start, internal_end = read_path(unit_dir / "internal.rpt")
            worst = re.search(r"worst slack max (-?[\d.]+)", (unit_dir / "worst_slack.txt").read_text())
            if not worst or abs(float(worst.group(1)) - slack) > 0.05:
                raise ValueError(f"worst path {slack} ps differs from worst_slack.txt")
            problems = read_check(unit_dir / "check.txt")
            macros = len(re.findall(r"^\s*cell \(", (unit_dir / "ram_macros.lib").read_text(), re.M))
        except (OSError, ValueError) as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append((unit, cells, flops, macros, problems, slack, start, end,
                     internal_slack, internal_start, internal_end))

    # Print the table
    lines = [f"Setup timing at the slow corner, clock period {args.period} ps", ""]
    if top_lines:
        lines += top_lines + [""]
    header = ("unit", "cells", "flops", "macros", "check_problems", "slack_ps", "startpoint", "endpoint",
              "internal_slack_ps", "internal_startpoint", "internal_endpoint")
    lines.append("\t".join(header))
    for row in rows:
        lines.append("\t".join(str(field) for field in row))
    violations = [row[0] for row in rows if row[5] < 0]
    problems = [row[0] for row in rows if row[4] > 0]
    lines.append("")
    lines.append(f"units timed: {len(rows)} of {len(args.units)}")
    lines.append(f"units with negative setup slack: {len(violations)} {' '.join(violations)}")
    lines.append(f"units with netlist check problems: {len(problems)} {' '.join(problems)}")
    for error in errors:
        lines.append(f"FAILED {error}")
    summary = "\n".join(lines) + "\n"
    (Path(args.dir) / "summary.txt").write_text(summary)
    print(summary, end="")

    if errors or violations or problems:
        print("synth: FAIL")
        sys.exit(1)
    print("synth: PASS")


if __name__ == "__main__":
    main()
