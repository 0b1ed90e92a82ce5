#!/usr/bin/env python3
# Unit synthesis summary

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


def read_check(check_file):
    match = re.search(r"Found and reported (\d+) problems", check_file.read_text())
    if not match:
        raise ValueError(f"no check result in {check_file}")
    return int(match.group(1))


def read_path(report_file):
    text = report_file.read_text()
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not (start and end and slack):
        raise ValueError(f"no complete path in {report_file}")
    return float(slack.group(1)), start.group(1), end.group(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--period", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    errors = []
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
            problems = read_check(unit_dir / "check.txt")
            macros = len(re.findall(r"^\s*cell \(", (unit_dir / "ram_macros.lib").read_text(), re.M))
        except (OSError, ValueError) as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append((unit, cells, flops, macros, problems, slack, start, end,
                     internal_slack, internal_start, internal_end))

    # Print the table
    lines = [f"Setup timing at the slow corner, clock period {args.period} ps", ""]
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
