#!/usr/bin/env python3
# Elaborate plw_top at illegal and legal parameter values

import argparse
import re
import shutil
import subprocess
import sys

TIMEOUT = 600

# Match an elaboration error that the design raises itself
OWN_MESSAGE = {
    "slang": re.compile(r"^(rtl/\S+?):\d+:\d+: error: \$(?:error|fatal) encountered: (.*)$"),
    "verilator": re.compile(r"^%(?:Warning|Error)-USER(?:ERROR|FATAL): (rtl/\S+?):\d+:\d+: (.*)$"),
}


def command(tool, setting, files):
    name, value = setting.split("=")
    if tool == "slang":
        return ["slang", "--top", "plw_top", "-G", f"{name}={value}"] + files
    return ["verilator", "--lint-only", "-Wall", "--top-module", "plw_top",
            "rtl/lint_waivers.vlt", f"-G{name}={value}"] + files


def elaborate(tool, setting, files):
    """(exit status, output lines, own messages naming the parameter) of one elaboration."""
    name = setting.split("=")[0]
    try:
        run = subprocess.run(command(tool, setting, files), stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return None, [f"no result after {TIMEOUT} s"], []
    lines = run.stdout.splitlines()

    # Keep the design's own messages that name the parameter
    own = []
    for line in lines:
        match = OWN_MESSAGE[tool].match(line)
        if match and name in match.group(2):
            own.append(f"{match.group(1)}: {match.group(2)}")
    return run.returncode, lines, own


def check(tool, setting, files, refused):
    """Whether the elaboration had the wanted result, and a line that says what happened."""
    status, lines, own = elaborate(tool, setting, files)
    if status is None:
        return False, lines[0]
    if refused:
        if status != 0 and own:
            return True, f"refused: {own[0]}"
        if status == 0:
            return False, "accepted"
        errors = [line for line in lines if "error" in line.lower()]
        first = errors[0] if errors else f"exit {status} without an error line"
        return False, f"refused without a message of the design naming the parameter: {first}"
    if own:
        return False, f"refused: {own[0]}"
    if status != 0:
        errors = [line for line in lines if "error" in line.lower() or "%Warning" in line]
        return False, f"exit {status}: {errors[0] if errors else 'no error line'}"
    if tool == "slang" and not any(line.startswith("Build succeeded") for line in lines):
        return False, "exit 0 without the closing line of a successful build"
    return True, "accepted"


def main():
    parser = argparse.ArgumentParser(description="elaborate plw_top at parameter values")
    parser.add_argument("--tool", required=True, choices=sorted(OWN_MESSAGE))
    parser.add_argument("--refused", nargs="*", default=[], help="NAME=VALUE to be refused")
    parser.add_argument("--accepted", nargs="*", default=[], help="NAME=VALUE to be accepted")
    parser.add_argument("--known", nargs="*", default=[],
                        help="NAME=VALUE known to fail, reported without failing")
    parser.add_argument("files", nargs="+", help="design files")
    args = parser.parse_args()

    # Fail when the tool is missing, so that no value passes unchecked
    if shutil.which(args.tool) is None:
        print(f"{args.tool} not found")
        print("0 passed, 1 failed")
        return 1

    # Elaborate each value and compare with the wanted result
    passed = failed = 0
    runs = [(setting, True) for setting in args.refused]
    runs += [(setting, False) for setting in args.accepted]
    for setting, refused in runs:
        if not re.fullmatch(r"[A-Z_]+=-?\d+", setting):
            print(f"{setting}: not a NAME=VALUE setting")
            failed += 1
            continue
        good, text = check(args.tool, setting, args.files, refused)
        wanted = "refused" if refused else "accepted"
        if setting in args.known:
            note = "now as wanted, take it off the list" if good else text
            print(f"known failing {args.tool} {setting} ({wanted} wanted): {note}")
            continue
        print(f"{args.tool} {setting} ({wanted} wanted): {'pass' if good else 'FAIL'}, {text}")
        if good:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if passed and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
