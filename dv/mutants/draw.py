#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each line's fault from a fixed operator list."""
import argparse
import csv
import os
import re
import subprocess
import sys

CONTROL_WORDS = re.compile(r"valid|ready|state|\bif\b|case|enable|_en\b|busy|done|full|empty|halt|count|last|first")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("'1;", "'0;"),
    ("'0;", "'1;"),
    ("[0]", "[1]"),
    ("~", ""),
    ("!", ""),
]

SKIP = re.compile(r"^\s*(//|for\b|assert|cover|assume|plw_\w+\s*:|logic\b|input\b|output\b|parameter\b|localparam\b|typedef\b|import\b|module\b|end|begin|`|\$)")


def eligible(path):
    rows = []
    in_assert = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("// Assertions"):
                in_assert = True
            if in_assert or not stripped or SKIP.match(stripped):
                continue
            if "<=" not in stripped and "=" not in stripped and not stripped.startswith(("if", "else if")):
                continue
            code = stripped.split("//")[0]
            for old, new in OPERATORS:
                probe = code.replace("<=", "\x00") if old in (" < ", "<") else code
                if old in probe:
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind, old, new, text.rstrip("\n")))
                    break
    return rows


def shuf(lines, count, seed, workdir):
    source = os.path.join(workdir, f"shuf_source_{seed}")
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode()[:65536])
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines).encode(), capture_output=True, check=True)
    return result.stdout.decode().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="unit=test-target,file,file;...")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control rows to draw (default half of --count)")
    parser.add_argument("--data", type=int, help="data rows to draw (default half of --count)")
    parser.add_argument("--seed", default="plaster")
    parser.add_argument("--workdir", default="build/mutants")
    args = parser.parse_args()

    os.makedirs(args.workdir, exist_ok=True)
    units = {}
    for spec in args.units.split(";"):
        name, rest = spec.split("=")
        target, *files = rest.split(",")
        units[name] = (target, files)

    pool = {"control": [], "data": []}
    for name, (target, files) in units.items():
        for path in files:
            for row in eligible(path):
                pool[row[2]].append("\t".join([name, target, row[0], str(row[1])]))
    print(f"eligible lines: {len(pool['control'])} control, {len(pool['data'])} data")

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.reader(handle, delimiter="\t"))[1:]
    # Leave out the lines that rows already hold, by file and line
    taken = {(row[4], row[5]) for row in existing}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    wanted = {"control": args.control if args.control is not None else args.count // 2,
              "data": args.data if args.data is not None else args.count // 2}

    drawn = []
    for kind in ("control", "data"):
        lines = [line for line in pool[kind] if tuple(line.split("\t")[2:4]) not in taken]
        drawn += [(kind, line) for line in shuf(lines, wanted[kind], f"{args.seed}-{kind}", args.workdir)]

    with open(args.table, "a") as handle:
        if not existing:
            handle.write("id\tunit\tkind\ttest\tfile\tline\told\tnew\twaiver\n")
        for kind, line in drawn:
            name, target, path, number = line.split("\t")
            rows = [row for row in eligible(path) if row[1] == int(number)]
            _, _, _, old, new, text = rows[0]
            mutated = text.replace(old, new, 1)
            handle.write(f"M{next_id:02d}\t{name}\t{kind}\t{target}\t{path}\t{number}\t{text.strip()}\t{mutated.strip()}\t\n")
            next_id += 1
    print(f"added {len(drawn)} rows to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
