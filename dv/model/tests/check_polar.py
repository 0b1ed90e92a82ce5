#!/usr/bin/env python3
"""Polar construction against the reference."""

import argparse
import sys
from pathlib import Path

import numpy as np
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import polar_reference as ref  # noqa: E402
from check_runner import check, expect, run  # noqa: E402
from plw_model import polar  # noqa: E402

SEED = 20260215
PAYLOADS_PER_CODE = 3
CRC_LENGTH = 24
LEVELS = (1, 2, 4, 8, 16)
MODES = ("repetition", "puncturing", "shortening")


def block_codes():
    """(A, K, E) of every candidate that the block decodes."""
    for level in LEVELS:
        E = 108 * level
        for A in range(12, 141):
            K = A + CRC_LENGTH
            if K <= E:
                yield A, K, E


def block_codes_in_mode(mode):
    """(K, N, E) of every block code that the reference selects in one mode."""
    for _, K, E in block_codes():
        N = ref.mother_code_length(K, E)
        if ref.selection_mode(K, N, E) == mode:
            yield K, N, E


def wider_codes():
    """(A, K, E) of every K of the block with every E from K to the largest mother code."""
    for A in range(12, 141):
        K = A + CRC_LENGTH
        for E in range(K, 2 ** ref.N_MAX_LOG2 + 1):
            yield A, K, E


class Mismatches:
    """Differences of one kind, printed and counted at the end of a check."""

    def __init__(self, what):
        self.what = what
        self.items = []

    def add(self, text):
        self.items.append(text)


def finish(*groups):
    failed = []
    for group in groups:
        for text in group.items[:8]:
            print(f"    differs: {text}")
        if group.items:
            failed.append(f"{len(group.items)} {group.what}")
    expect(not failed, ", ".join(failed) + " differ")


def describe(positions, limit=12):
    positions = sorted(positions)
    text = " ".join(str(p) for p in positions[:limit])
    return text + (" ..." if len(positions) > limit else "")


# Reference against hand-worked cases
@check
def reference_mother_code_length():
    # Worked by hand from TS 38.212 section 5.3.1, including cases outside the block's E
    cases = {
        (36, 108): 128, (64, 108): 128, (36, 216): 256, (164, 216): 256, (36, 432): 512,
        (164, 864): 512, (36, 1728): 512, (36, 130): 128, (12, 200): 128, (100, 1000): 512,
        (20, 80): 128, (36, 101): 128, (12, 36): 32,
    }
    for (K, E), N in cases.items():
        got = ref.mother_code_length(K, E)
        expect(got == N, f"K={K} E={E}: N = {got}, want {N}")


@check
def reference_subblock_index():
    expect(list(ref.subblock_index(32)) == list(ref.SUBBLOCK_PATTERN), "N = 32 is P itself")
    J = ref.subblock_index(64)
    expect([int(J[n]) for n in (0, 1, 6, 7, 8, 9, 62, 63)] == [0, 1, 8, 9, 6, 7, 62, 63], "N = 64 hand values")
    for N in (32, 64, 128, 256, 512):
        expect(sorted(ref.subblock_index(N)) == list(range(N)), f"N = {N}: not a permutation")


@check
def reference_prefrozen_set():
    # Worked by hand from sections 5.3.1.2 and 5.4.1.1
    cases = {
        (36, 128, 108): set(range(42)),
        (64, 128, 108): set(range(108, 128)),
        (20, 128, 80): set(range(52)) | set(range(64, 72)),
        (36, 128, 101): set(range(46)),
        (36, 256, 216): set(range(84)),
        (36, 512, 432): set(range(168)),
        (36, 512, 864): set(),
    }
    for (K, N, E), wanted in cases.items():
        got = set(ref.prefrozen_set(K, N, E))
        expect(got == wanted, f"K={K} N={N} E={E}: {describe(got ^ wanted)} differ")


@check
def reference_frozen_set_matches_py3gpp_without_prefrozen():
    for N in (128, 256, 512):
        for K in (36, 64, 100, 164):
            if K > N:
                continue
            _, info = generate_5g_ranking(K, N)
            expect(ref.information_set(K, N, N) == sorted(int(i) for i in info), f"K={K} N={N}")


@check
def reference_shortened_bits_are_zero():
    # Shortened positions form a set that no information bit reaches through G_N
    rng = np.random.default_rng(SEED)
    count = 0
    for K, N, E in block_codes_in_mode("shortening"):
        information = ref.information_set(K, N, E)
        u = np.zeros(N, dtype=np.uint8)
        u[information] = rng.integers(0, 2, K)
        d = ref.polar_transform(u)
        expect(not d[ref.untransmitted_positions(K, N, E)].any(), f"K={K} E={E}: shortened bit set")
        count += 1
    print(f"    {count} shortened codes")


@check
def reference_encoder_matches_py3gpp():
    rng = np.random.default_rng(SEED)
    count = 0
    for K, N, E in block_codes_in_mode("repetition"):
        c = rng.integers(0, 2, K)
        wanted = nrRateMatchPolar(nrPolarEncode(c, E, nmax=N.bit_length() - 1, iil=True), K, E)
        expect(np.array_equal(ref.encode(c, K, N, E), wanted), f"K={K} E={E}")
        count += 1
    print(f"    {count} repetition codes")


# Model against reference, every code of the block
def _parameter_compare(codes):
    mismatches = Mismatches("code parameters")
    for A, K, E in codes:
        N = ref.mother_code_length(K, E)
        mode = ref.selection_mode(K, N, E)
        got = polar.code_params(A, E)
        if tuple(got) != (K, N, mode):
            mismatches.add(f"A={A} E={E}: model {got}, reference {(K, N, mode)}")
    return mismatches


def _frozen_set_compare(codes):
    information = Mismatches("information sets")
    prefrozen = Mismatches("pre-frozen sets")
    for K, N, E in codes:
        wanted = ref.information_set(K, N, E)
        got = sorted(int(i) for i in polar.info_positions(K, N, E))
        mask = np.asarray(polar.frozen_mask(K, N, E), dtype=bool)
        from_mask = sorted(int(i) for i in np.flatnonzero(~mask))
        mode = ref.selection_mode(K, N, E)
        if got != wanted or from_mask != wanted:
            information.add(f"K={K} N={N} E={E} {mode}: information only in model "
                            f"{describe(set(got) - set(wanted))}, only in reference {describe(set(wanted) - set(got))}, "
                            f"frozen mask agrees with info_positions: {from_mask == got}")
        unfrozen = [q for q in ref.prefrozen_set(K, N, E) if not mask[q]]
        if unfrozen:
            prefrozen.add(f"K={K} N={N} E={E} {mode}: not frozen in the model {describe(unfrozen)}")
    return information, prefrozen


@check
def model_code_parameters():
    counts = {(level, mode): 0 for level in LEVELS for mode in MODES}
    for _, K, E in block_codes():
        N = ref.mother_code_length(K, E)
        counts[(E // 108, ref.selection_mode(K, N, E))] += 1
    for level in LEVELS:
        print(f"    AL{level:<2} E={108 * level:<4} " +
              ", ".join(f"{mode} {counts[(level, mode)]}" for mode in MODES))
    totals = {mode: sum(counts[(level, mode)] for level in LEVELS) for mode in MODES}
    print(f"    {sum(totals.values())} codes: " + ", ".join(f"{mode} {totals[mode]}" for mode in MODES))
    finish(_parameter_compare(block_codes()))
    expect(all(totals.values()), "a selection mode is not reached")


@check
def model_frozen_set():
    codes = [(K, ref.mother_code_length(K, E), E) for _, K, E in block_codes()]

    # Count the codes whose information set the pre-frozen set changes
    changed = dict.fromkeys(MODES, 0)
    for K, N, E in codes:
        unconstrained = sorted(int(q) for q in ref.reliability_sequence(N)[N - K:])
        changed[ref.selection_mode(K, N, E)] += ref.information_set(K, N, E) != unconstrained
    print(f"    {len(codes)} codes, information set moved by the pre-frozen set in " +
          ", ".join(f"{changed[mode]} {mode}" for mode in MODES))
    finish(*_frozen_set_compare(codes))
    expect(changed["puncturing"] and changed["shortening"], "no code moved by the pre-frozen set")


@check
def model_rate_recovery():
    # Give nonzero LLRs below +127 so that a zero or +127 in the output can only be a fill
    rng = np.random.default_rng(SEED + 1)
    values = Mismatches("recovered LLR vectors")
    fills = Mismatches("fill positions")
    count = 0
    for _, K, E in block_codes():
        N = ref.mother_code_length(K, E)
        mode = ref.selection_mode(K, N, E)
        for _ in range(2):
            llrs = rng.integers(-126, 127, E)
            llrs[llrs == 0] = 1
            wanted = ref.rate_recover(llrs, K, N, E)
            got = np.asarray(polar.rate_recover(llrs, K, N, E), dtype=np.int64)
            count += 1
            if got.shape != wanted.shape or not np.array_equal(got, wanted):
                differ = np.flatnonzero(got != wanted) if got.shape == wanted.shape else []
                values.add(f"K={K} N={N} E={E} {mode}: positions {describe(differ)}")
                break
        if mode != "repetition" and got.shape == (N,):
            fill = 0 if mode == "puncturing" else ref.LLR_MAX
            filled = sorted(int(j) for j in np.flatnonzero(got == fill))
            if filled != ref.untransmitted_positions(K, N, E):
                fills.add(f"K={K} N={N} E={E} {mode}: {fill} in the model at {describe(filled)}")
    print(f"    {count} vectors")
    finish(values, fills)


@check
def model_encoder():
    rng = np.random.default_rng(SEED + 2)
    mismatches = Mismatches("codewords")
    counts = dict.fromkeys(MODES, 0)
    py3gpp_count = 0
    for _, K, E in block_codes():
        N = ref.mother_code_length(K, E)
        mode = ref.selection_mode(K, N, E)
        for payload in range(PAYLOADS_PER_CODE):
            c = rng.integers(0, 2, K).astype(np.uint8)
            wanted = ref.encode(c, K, N, E)
            got = np.asarray(polar.encode(c, K, N, E)).astype(np.uint8)
            counts[mode] += 1
            if got.shape != wanted.shape or not np.array_equal(got, wanted):
                differ = np.flatnonzero(got != wanted) if got.shape == wanted.shape else []
                mismatches.add(f"K={K} N={N} E={E} {mode}: {len(differ)} bits, at {describe(differ)}")
                break

            # Compare the first payload of each repetition code with py3gpp too
            if mode == "repetition" and payload == 0:
                transform = nrPolarEncode(c.astype(int), E, nmax=N.bit_length() - 1, iil=True)
                py3gpp_count += 1
                if not np.array_equal(got, nrRateMatchPolar(transform, K, E)):
                    mismatches.add(f"K={K} N={N} E={E}: model differs from py3gpp")
    print("    payloads: " + ", ".join(f"{mode} {counts[mode]}" for mode in MODES) +
          f", {py3gpp_count} also against py3gpp")
    finish(mismatches)
    expect(py3gpp_count and all(counts.values()), "a mode has no payload")


# Model against reference beyond the block's E
@check
def model_wider_e_range():
    # Reach the rules that E = 108 x L never exercises: an odd E in the pre-freeze bound, the
    # 9N/16 branch and K/E exactly 7/16
    codes = list(wider_codes())
    modes = dict.fromkeys(MODES, 0)
    branches = {"3N/4 bound": 0, "9N/16 bound": 0, "odd E in puncturing": 0, "K/E = 7/16": 0}
    for _, K, E in codes:
        N = ref.mother_code_length(K, E)
        mode = ref.selection_mode(K, N, E)
        modes[mode] += 1
        branches["K/E = 7/16"] += 16 * K == 7 * E
        if mode == "puncturing":
            branches["3N/4 bound" if 4 * E >= 3 * N else "9N/16 bound"] += 1
            branches["odd E in puncturing"] += E % 2
    print(f"    {len(codes)} codes: " + ", ".join(f"{mode} {modes[mode]}" for mode in MODES))
    print("    rules reached: " + ", ".join(f"{name} {count}" for name, count in branches.items()))
    finish(_parameter_compare(codes),
           *_frozen_set_compare([(K, ref.mother_code_length(K, E), E) for _, K, E in codes]))
    expect(all(modes.values()) and all(branches.values()), "a rule is not reached")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("checks", nargs="*")
    return run("polar", parser.parse_args().checks)


if __name__ == "__main__":
    sys.exit(main())
