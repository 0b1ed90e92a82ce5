#!/usr/bin/env python3
"""Layout summary of the units run by make pnr."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

FLOW_SUBDIR = Path("asap7") / "plw" / "base"
CORNERS = ("WC", "BC")

COLUMNS = (
    ("Unit", "unit"),
    ("Cells", "cells"),
    ("Area (µm²)", "area"),
    ("Util.", "utilization"),
    ("Macros", "macros"),
    ("Hold buffers", "hold_buffers"),
    ("WC setup", "WC_setup_slack"),
    ("WC hold", "WC_hold_slack"),
    ("WC TNS", "WC_tns"),
    ("BC setup", "BC_setup_slack"),
    ("BC hold", "BC_hold_slack"),
    ("BC TNS", "BC_tns"),
    ("DRC", "drc"),
    ("Unrouted", "unrouted"),
    ("Skew", "skew"),
    ("Memory (GB)", "memory"),
    ("Run time", "run_time"),
)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def corner_figures(path):
    """Parse the figures that syn/pnr_sta.tcl wrote for each corner."""
    figures = {}
    number = r"(-?[0-9.]+(?:e[+-]?[0-9]+)?)"
    for line in read_text(path).splitlines():
        match = re.fullmatch(
            rf"(\w+) setup_slack {number} setup_tns {number} hold_slack {number} hold_tns {number}",
            line.strip(),
        )
        if match:
            corner = match.group(1)
            for index, name in enumerate(("setup_slack", "setup_tns", "hold_slack", "hold_tns")):
                figures[f"{corner}_{name}"] = float(match.group(index + 2))
            continue
        match = re.fullmatch(rf"skew setup {number} hold {number}", line.strip())
        if match:
            figures["skew_setup"] = float(match.group(1))
            figures["skew_hold"] = float(match.group(2))
            continue
        match = re.fullmatch(r"unrouted (\d+)", line.strip())
        if match:
            figures["unrouted"] = int(match.group(1))
            continue
        if line.strip():
            raise ReportError(f"cannot parse line of {path}: {line!r}")
    for corner in CORNERS:
        for name in ("setup_slack", "setup_tns", "hold_slack", "hold_tns"):
            if f"{corner}_{name}" not in figures:
                raise ReportError(f"no {corner} {name} in {path}")
    for name in ("skew_setup", "unrouted"):
        if name not in figures:
            raise ReportError(f"no {name} in {path}")
    return figures


def drc_count(path):
    """Count the violations listed in the detailed router's DRC report."""
    text = read_text(path)
    return sum(1 for line in text.splitlines() if line.startswith("violation type"))


def peak_memory(log_dir):
    peaks = []
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            peaks.append(int(match.group(1)))
    if not peaks:
        raise ReportError(f"no peak memory in the logs of {log_dir}")
    return max(peaks) / 1024 / 1024


def hold_buffers(log_dir):
    """Add up the hold buffers that timing repair inserted after clock tree synthesis and global route."""
    total = 0
    for stage in ("4_1_cts.log", "5_1_grt.log"):
        text = read_text(log_dir / stage)
        total += sum(int(count) for count in re.findall(r"Inserted (\d+) hold buffers", text))
    return total


def unit_row(root, unit, period):
    work = root / unit
    logs = work / "logs" / FLOW_SUBDIR
    reports = work / "reports" / FLOW_SUBDIR
    if not (work / "done").is_file():
        raise ReportError(f"{unit} has not finished (no {work / 'done'})")

    # Refuse a layout made at another clock than the constraints give now
    period_path = work / "results" / FLOW_SUBDIR / "clock_period.txt"
    flow_period = read_text(period_path).strip()
    try:
        if float(flow_period) != float(period):
            raise ReportError(f"{unit} was laid out at {flow_period} ps, not at the {period} ps of the constraints")
    except ValueError as error:
        raise ReportError(f"cannot parse the period {flow_period!r} in {period_path}") from error

    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    figures = corner_figures(reports / "7_corners.txt")

    drc_metric = int(read_metric(route, "detailedroute__route__drc_errors", route_path))
    drc_listed = drc_count(reports / "5_route_drc.rpt")
    if drc_metric != drc_listed:
        raise ReportError(f"{unit}: router reports {drc_metric} violations but lists {drc_listed}")

    seconds = int(read_text(work / "flow_seconds.txt").strip())
    row = {
        "unit": unit,
        "cells": int(read_metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "area": read_metric(finish, "finish__design__instance__area", finish_path),
        "utilization": read_metric(finish, "finish__design__instance__utilization", finish_path),
        "macros": int(read_metric(finish, "finish__design__instance__count__macros", finish_path)),
        "drc": drc_metric,
        "memory": peak_memory(logs),
        "hold_buffers": hold_buffers(logs),
        "seconds": seconds,
    }
    row.update(figures)
    row["BC_tns"] = figures["BC_setup_tns"] + figures["BC_hold_tns"]
    row["WC_tns"] = figures["WC_setup_tns"] + figures["WC_hold_tns"]
    return row


def format_cell(row, key):
    if key == "unit":
        return row["unit"]
    if key in ("cells", "macros", "hold_buffers", "drc", "unrouted"):
        return f"{row[key]:,}"
    if key == "area":
        return f"{row[key]:,.0f}"
    if key == "utilization":
        return f"{100 * row[key]:.0f} %"
    if key == "memory":
        return f"{row[key]:.1f}"
    if key == "skew":
        return f"{row['skew_setup']:.1f}"
    if key == "run_time":
        return f"{row['seconds'] // 3600}:{row['seconds'] // 60 % 60:02d}"
    return f"{row[key]:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="make pnr work folder")
    parser.add_argument("--period", required=True, help="clock period of the constraints in ps")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"== layout summary of {len(args.units)} units")
    rows = []
    failures = []
    for unit in args.units:
        try:
            rows.append(unit_row(args.dir, unit, args.period))
            print(f"   {unit}: read")
        except ReportError as error:
            failures.append(str(error))
            print(f"   {unit}: {error}")

    lines = [
        f"Layout figures from make pnr (stock OpenROAD flow, ASAP7, {args.period} ps clock).",
        "Slack, TNS and skew in ps; TNS sums setup and hold.",
        "",
    ]
    widths = [len(title) for title, _ in COLUMNS]
    cells = [[format_cell(row, key) for _, key in COLUMNS] for row in rows]
    for line in cells:
        widths = [max(width, len(cell)) for width, cell in zip(widths, line)]
    lines.append("  ".join(title.ljust(width) for (title, _), width in zip(COLUMNS, widths)))
    for line in cells:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(line, widths)))

    problems = list(failures)
    for row in rows:
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack = row[f"{corner}_{check}_slack"]
                # Count a slack printed as -0.0 as negative too
                if math.copysign(1.0, slack) < 0:
                    problems.append(f"{row['unit']}: {check} slack {slack:.1f} ps at {corner}")
        if row["drc"]:
            problems.append(f"{row['unit']}: {row['drc']} router DRC violations")
        if row["unrouted"]:
            problems.append(f"{row['unit']}: {row['unrouted']} unrouted nets")
    if problems:
        lines.append("")
        lines.extend(f"FAIL {problem}" for problem in problems)

    text = "\n".join(lines) + "\n"
    (args.dir / "summary.txt").parent.mkdir(parents=True, exist_ok=True)
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    if problems:
        sys.exit(1)


if __name__ == "__main__":
    main()
