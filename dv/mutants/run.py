#!/usr/bin/env python3
"""Apply each mutant of the enabled units to a copy of the tree and run its test."""
import argparse
import collections
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
import time

COPY = ["rtl", "dv", "syn", "sw", "Makefile"]
HERE = os.path.dirname(os.path.abspath(__file__))

# Proofs that stand in for a test: row kind, script and the flag of its optional argument
PROOFS = {"equiv": "equiv.py", "nextstate": "nextstate.py"}
PROOF_OPTIONS = {"equiv": "--depth", "nextstate": "--relation"}

# Mutant builds keep each module in its own C++ files and share a compiler cache, so a copy
# recompiles little more than the module that carries its fault. The group count is fixed,
# because Verilator otherwise groups the files by its job count, and a group with any change in
# it is compiled again.
MUTANT_MAKE_ARGS = ["COVER=0", "VSIM_EXTRA=-fno-inline --output-split 3000 --output-groups 16"]

# Testbenches and vector files of the unmodified tree, by test. A testbench is built there only
# when two or more rows run its test, to fill the compiler cache. Vectors come from the model
# alone, so each mutant copy gets those of the unmodified tree instead of writing its own.
BINARIES = {
    "test-top-": ["top-bin"],
    "test-list_dec": ["build/list_dec/obj_q4/Vtb_list_dec", "build/list_dec/obj_q2/Vtb_list_dec"],
    "test-cand_gen": ["build/cand_gen/list/Vtb_cand_gen", "build/cand_gen/arith/Vtb_cand_gen_arith"],
    "test-crc_check": ["build/crc_check/obj/Vtb_crc_check"],
    "test-llr_fetch": ["build/llr_fetch/obj/Vtb_llr_fetch"],
}
# Testbench binaries that a test builds in its copy, by test. A failing test whose binaries are
# missing afterwards did not build, and a failing test with no entry here is not judged.
BUILT = {
    "test-top-": ["build/top/obj/Vplw_tb_top"],
    "test-list_dec": ["build/list_dec/obj_q4/Vtb_list_dec", "build/list_dec/obj_q2/Vtb_list_dec"],
    "test-cand_gen": ["build/cand_gen/list/Vtb_cand_gen", "build/cand_gen/arith/Vtb_cand_gen_arith"],
    "test-crc_check": ["build/crc_check/obj/Vtb_crc_check"],
    "test-llr_fetch": ["build/llr_fetch/obj/Vtb_llr_fetch"],
    "test-rate_recover": ["build/rate_recover/obj/tb_rate_recover"],
    "test-report_wr": ["build/report_wr/obj/Vtb_report_wr"],
    "test-dec_dispatch": ["build/dec_dispatch/obj_1_2/Vtb_dec_dispatch",
                          "build/dec_dispatch/obj_2_2/Vtb_dec_dispatch",
                          "build/dec_dispatch/obj_2_3/Vtb_dec_dispatch"],
}
VECTORS = {
    "test-list_dec": ["build/list_dec/vectors.txt"],
    "test-llr_fetch": ["build/llr_fetch/vectors_full.txt", "build/llr_fetch/vectors_sample.txt"],
}


def build_env(args):
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = os.path.abspath(os.path.join(args.workdir, "ccache"))
        env["CCACHE_BASEDIR"] = os.path.abspath(args.repo)
    return env


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow a line that moved only when its text is unique, so that a mutant never lands on
        # a twin line
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def copy_tree(args, name):
    root = os.path.abspath(os.path.join(args.workdir, name))
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for item in COPY:
        source = os.path.join(args.repo, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(root, item), ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(source):
            shutil.copy(source, root)
    return root


def lookup(table, test):
    if test.startswith("test-top-"):
        return table.get("test-top-", [])
    return table.get(test, [])


def vectors(test):
    if test.startswith("test-top-"):
        return ["build/top/" + test[len("test-top-"):]]
    return VECTORS.get(test, [])


def link_venv(args, root):
    venv = os.path.abspath(os.path.join(args.repo, "build", "venv"))
    os.makedirs(os.path.join(root, "build"), exist_ok=True)
    if os.path.isdir(venv):
        os.symlink(venv, os.path.join(root, "build", "venv"))


def warm_cache(args, rows):
    root = copy_tree(args, "base")
    link_venv(args, root)
    tests = [row["test"] for row in rows if row["test"].partition(":")[0] not in PROOFS]
    users = collections.Counter(tuple(lookup(BINARIES, test)) for test in tests)
    targets = sorted({target for binaries, count in users.items() if count > 1 for target in binaries})
    for test in sorted(set(tests)):
        for path in vectors(test):
            targets.append(path + "/program.txt" if path.startswith("build/top/") else path)
    # Build nothing when no target is shared, because make with no target runs the default goal
    if not targets:
        print("mutants: no shared testbench or vector file to build", flush=True)
        return True
    print(f"mutants: building the unmodified testbenches and vectors: {' '.join(targets)}", flush=True)
    build = subprocess.run(["make", "-s", f"-j{args.jobs}", "JOBS=2"] + MUTANT_MAKE_ARGS + targets, cwd=root,
                           env=build_env(args), capture_output=True, text=True)
    if build.returncode != 0:
        print(build.stdout[-400:] + build.stderr[-400:])
    return build.returncode == 0


def copy_vectors(args, test, root):
    base = os.path.join(os.path.abspath(args.workdir), "base")
    for path in vectors(test):
        source = os.path.join(base, path)
        target = os.path.join(root, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        elif os.path.exists(source):
            shutil.copy2(source, target)


def timed_run(row, args):
    start = time.monotonic()
    ident, verdict, tail = run_one(row, args)
    # Keep the verdict and the end of the output, and drop the copy to free its build space
    root = os.path.abspath(os.path.join(args.workdir, row["id"]))
    if not args.keep:
        shutil.rmtree(root, ignore_errors=True)
    with open(root + ".log", "w") as handle:
        handle.write(f"{verdict}\n{tail}\n")
    return ident, verdict, tail, time.monotonic() - start


def run_one(row, args):
    root = copy_tree(args, row["id"])
    if not apply(row, root):
        return row["id"], "line gone or ambiguous", ""
    link_venv(args, root)
    copy_vectors(args, row["test"], root)
    files = [line.split("#")[0].strip() for list_file in ("plw.f", "plw_macros.f")
             for line in open(os.path.join(root, "rtl", list_file))]
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "--top-module", "plw_top"] + [name for name in files if name],
                          cwd=root, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "does not build", lint.stdout[-400:] + lint.stderr[-400:]
    # Prove an equivalent mutant against the original instead of running a test
    kind, _, spec = row["test"].partition(":")
    if kind in PROOFS:
        top, _, option = spec.partition(":")
        command = [sys.executable, os.path.join(HERE, PROOFS[kind]), "--gold", args.repo, "--gate", root,
                   "--top", top, "--workdir", os.path.join(root, "build", kind)]
        if option:
            command += [PROOF_OPTIONS[kind], option]
        # Run the proof in its own process group, so that a time-out also stops its solvers
        proof = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                 start_new_session=True)
        try:
            output, _ = proof.communicate(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGKILL)
            proof.communicate()
            return row["id"], "timeout", ""
        return row["id"], "equivalent" if proof.returncode == 0 else "not shown equivalent", output[-300:]

    try:
        test = subprocess.run(["make", "-s", row["test"], "JOBS=2"] + MUTANT_MAKE_ARGS, cwd=root,
                              env=build_env(args), capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    output = test.stdout + test.stderr
    if test.returncode != 0:
        # Count a failure as a kill only when the testbench of the copy was built
        binaries = lookup(BUILT, row["test"])
        if not binaries:
            return row["id"], "failed, testbench build not checked", output[-300:]
        missing = [path for path in binaries if not os.path.exists(os.path.join(root, path))]
        if missing:
            return row["id"], "does not build", output[-300:]
        return row["id"], "killed", output[-300:]
    return row["id"], "survived", output[-300:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--known", default="dv/mutants/known_survivors.txt")
    parser.add_argument("--workdir", default="build/mutants")
    parser.add_argument("--repo", default=".")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", help="comma-separated row ids to run, whatever their unit")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy of the tree")
    args = parser.parse_args()
    args.repo = os.path.abspath(args.repo)

    with open(args.enabled) as handle:
        enabled = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")]
    waived = {row["id"]: row["waiver"] for row in rows if row.get("waiver")}
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most two are allowed")
        return 1
    known = set()
    if os.path.exists(args.known):
        with open(args.known) as handle:
            known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    selected = [row for row in rows if row["unit"] in enabled]
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no row {' '.join(sorted(unknown))} in the table")
            print("0 passed, 1 failed")
            return 1
        selected = [row for row in rows if row["id"] in wanted]
    # Start the proofs and the rows whose check rebuilds the top-level or decoder testbench first
    selected.sort(key=lambda row: not (row["test"].startswith(("test-top-", "test-list_dec"))
                                       or row["test"].partition(":")[0] in PROOFS))
    if args.only:
        print(f"mutants: {len(rows)} in the table, running {len(selected)}: {args.only}")
    else:
        print(f"mutants: {len(rows)} in the table, {len(selected)} of enabled units {sorted(enabled)}")

    # Proof rows build no testbench
    needs_build = any(row["test"].partition(":")[0] not in PROOFS for row in selected)
    if needs_build and not warm_cache(args, selected):
        print("mutants: the unmodified testbenches do not build")
        print("0 passed, 1 failed")
        return 1

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed_run, row, args) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, tail, seconds = future.result()
            results[ident] = verdict
            print(f"{ident}: {verdict} ({seconds / 60:.1f} min)", flush=True)
            if verdict not in ("killed", "equivalent"):
                print(tail, flush=True)

    killed = sum(1 for verdict in results.values() if verdict == "killed")
    equivalent = sorted(ident for ident, verdict in results.items() if verdict == "equivalent")
    excused = sorted(ident for ident, verdict in results.items() if verdict == "survived" and ident in waived)
    listed = sorted(ident for ident, verdict in results.items()
                    if verdict == "survived" and ident in known and ident not in waived)
    bad = sorted(ident for ident, verdict in results.items()
                 if verdict not in ("killed", "equivalent") and ident not in excused and ident not in listed)
    print(f"killed: {killed}, proved equivalent: {' '.join(equivalent) or 'none'}")
    for ident in excused:
        print(f"waived {ident}: {waived[ident]}")
    print(f"known survivors, listed as known issues: {' '.join(listed) or 'none'}")
    print(f"unexpected results: {' '.join(bad) or 'none'}")
    print(f"{killed + len(equivalent)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
