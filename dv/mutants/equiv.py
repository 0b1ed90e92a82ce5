#!/usr/bin/env python3
"""Prove a mutated copy of one unit equivalent to the original with Yosys's equivalence passes."""
import argparse
import os
import subprocess
import sys

SCRIPT = """\
{read_gold}
prep -flatten -top {top}
rename {top} gold
design -stash gold
{read_gate}
prep -flatten -top {top}
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -undef -seq {depth}
equiv_induct -undef -seq {depth}
equiv_status -assert
"""


def read_command(root, top):
    names = [line.split("#")[0].strip() for line in open(os.path.join(root, "rtl", "plw.f"))]
    files = " ".join(os.path.join(root, name) for name in names if name)
    return f"read_slang --ignore-assertions --unroll-limit=65536 {files} --top {top}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", required=True, help="tree with the original RTL")
    parser.add_argument("--gate", required=True, help="tree with the mutated RTL")
    parser.add_argument("--top", required=True, help="module compared")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--workdir", required=True)
    args = parser.parse_args()

    os.makedirs(args.workdir, exist_ok=True)
    script = os.path.join(args.workdir, "equiv.ys")
    log = os.path.join(args.workdir, "equiv.log")
    with open(script, "w") as handle:
        handle.write(SCRIPT.format(read_gold=read_command(os.path.abspath(args.gold), args.top),
                                   read_gate=read_command(os.path.abspath(args.gate), args.top),
                                   top=args.top, depth=args.depth))
    print(f"== equivalence of {args.top}, gold {args.gold}, gate {args.gate}", flush=True)
    result = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True, text=True)
    text = open(log).read() if os.path.exists(log) else result.stdout + result.stderr
    proven = result.returncode == 0 and "Equivalence successfully proven!" in text
    for line in text.splitlines():
        if "$equiv cells" in line or "are proven and" in line or "ERROR" in line:
            print(line.strip())
    print("equivalent" if proven else "not shown equivalent")
    return 0 if proven else 1


if __name__ == "__main__":
    sys.exit(main())
