#!/usr/bin/env python3
"""Write rate recovery test vectors with expected contexts from the reference model and py3gpp."""

import argparse
import os
import sys

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from plw_model import polar  # noqa: E402

E_PER_CCE = 108
CRC_LENGTH = 24
PAYLOAD_MIN = 12
PAYLOAD_MAX = 140
LLR_MAX = 127
MODE_CODES = {"repetition": 0, "puncturing": 1, "shortening": 2}
# Back-to-back worst trials for the steady-state interval
STEADY_TRIALS = 12


def py3gpp_repetition(llrs, K, N):
    """Expected context for a repetition trial, from py3gpp alone."""
    combined = nrRateRecoverPolar(np.asarray(llrs, dtype=float), K, N, discardRepetition=False)
    channel = np.clip(np.rint(combined).astype(int), -LLR_MAX, LLR_MAX)
    _, info = generate_5g_ranking(int(K), int(N))
    frozen = np.ones(N, dtype=bool)
    frozen[info] = False
    return channel, frozen, polar_precode_interleave(K)


def make_llrs(rng, E, style):
    if style == "high":
        return np.full(E, LLR_MAX, dtype=int)
    if style == "low":
        return np.full(E, -LLR_MAX, dtype=int)
    if style == "small":
        return rng.integers(-8, 9, E)
    return rng.integers(-LLR_MAX, LLR_MAX + 1, E)


def case_list(rng):
    """(al_log2, payload, llr style) in run order, with the sizes of the first two blocks."""
    cases = []
    # Isolated worst-case trials for the cycle counts, AL1, AL4 and AL16 first
    for al_log2 in (0, 2, 4, 1, 3):
        E = E_PER_CCE << al_log2
        payload = min(PAYLOAD_MAX, E - CRC_LENGTH)
        cases.append((al_log2, payload, "random"))
    clean = len(cases)
    # Worst trials back to back (A = 140, AL16, E = 1,728, N = 512)
    cases += [(4, PAYLOAD_MAX, "random")] * STEADY_TRIALS
    # Mode boundaries: 16 K <= 7 E is puncturing, so K = 47 and 94 are the last ones
    for al_log2, k_edge in ((0, 47), (1, 94)):
        for K in (k_edge - 1, k_edge, k_edge + 1, k_edge + 2):
            cases.append((al_log2, K - CRC_LENGTH, "random"))
    # Saturation of repeated copies and of single copies
    for al_log2 in range(5):
        for style in ("high", "low"):
            cases.append((al_log2, PAYLOAD_MIN, style))
    # Every K at every aggregation level where it fits
    sweep = []
    for al_log2 in range(5):
        E = E_PER_CCE << al_log2
        for payload in range(PAYLOAD_MIN, PAYLOAD_MAX + 1):
            if payload + CRC_LENGTH <= E:
                sweep.append((al_log2, payload, "random" if payload % 5 else "small"))
    order = rng.permutation(len(sweep))
    cases += [sweep[i] for i in order]
    return cases, clean, STEADY_TRIALS


def write_code_params(path):
    """N and mode for every K up to 164 and every E from K (at least 2) to 1,728."""
    sizes = set()
    lines = 0
    with open(path, "w", encoding="ascii") as out:
        for K in range(1, PAYLOAD_MAX + CRC_LENGTH + 1):
            for E in range(max(K, 2), (E_PER_CCE << 4) + 1):
                _, N, mode = polar.code_params(K - CRC_LENGTH, E)
                out.write(f"{E} {K} {N.bit_length() - 1} {MODE_CODES[mode]}\n")
                sizes.add(N)
                lines += 1
    print(f"gen_vectors: {lines} (E, K) pairs for the code parameter sweep, "
          f"N in {sorted(sizes)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output")
    parser.add_argument("--code-params", help="also write the N and mode sweep to this file")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases, clean, steady = case_list(rng)
    counts = {name: 0 for name in MODE_CODES}
    cross_checked = 0
    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"{len(cases)} {clean} {steady}\n")
        for index, (al_log2, payload, style) in enumerate(cases):
            E = E_PER_CCE << al_log2
            K, N, mode = polar.code_params(payload, E)
            llrs = make_llrs(rng, E, style)
            channel = np.asarray(polar.rate_recover(llrs, K, N, E), dtype=int)
            frozen = np.asarray(polar.frozen_mask(K, N, E), dtype=bool)
            pattern = np.asarray(polar.interleaver(K), dtype=int)
            if mode == "repetition":
                ref_channel, ref_frozen, ref_pattern = py3gpp_repetition(llrs, K, N)
                if not (np.array_equal(ref_channel, channel) and np.array_equal(ref_frozen, frozen)
                        and np.array_equal(ref_pattern, pattern)):
                    print(f"gen_vectors: model and py3gpp differ for AL{1 << al_log2} K={K}")
                    return 1
                channel, frozen, pattern = ref_channel, ref_frozen, ref_pattern
                cross_checked += 1
            counts[mode] += 1
            out.write(f"{index} {al_log2} {payload} {E} {N} {K} {MODE_CODES[mode]}\n")
            out.write(" ".join(str(int(v)) for v in llrs) + "\n")
            out.write(" ".join(str(int(v)) for v in channel) + "\n")
            out.write(" ".join("1" if f else "0" for f in frozen) + "\n")
            out.write(" ".join(str(int(v)) for v in pattern) + "\n")
    if args.code_params:
        write_code_params(args.code_params)
    summary = ", ".join(f"{counts[name]} {name}" for name in MODE_CODES)
    print(f"gen_vectors: {len(cases)} trials ({summary}, {steady} worst trials back to back), "
          f"{cross_checked} repetition trials taken from py3gpp and matched by the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
