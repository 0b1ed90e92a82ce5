# Model check runner

import time

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def run(label, selected):
    """Run every registered check, or the named ones, and end with the summary line"""
    passed = failed = 0
    start = time.perf_counter()
    for function in CHECKS:
        if selected and function.__name__ not in selected:
            continue
        began = time.perf_counter()
        try:
            function()
        except Exception as error:  # noqa: BLE001
            failed += 1
            print(f"FAIL {function.__name__}: {error}")
        else:
            passed += 1
            print(f"pass {function.__name__} ({time.perf_counter() - began:.1f} s)")
    print(f"{label} checks took {time.perf_counter() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0
