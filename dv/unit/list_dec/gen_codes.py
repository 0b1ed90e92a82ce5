#!/usr/bin/env python3
"""Write one decoder trial per legal code and list size, with the model's schedule costs."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from gen_vectors import Writer, channel, instruction_cycles  # noqa: E402
from plw_model import decoder, polar  # noqa: E402

PAYLOAD_MIN = 12
PAYLOAD_MAX = 140
LEVELS = (1, 2, 4, 8, 16)
BITS_PER_CCE = 108
RNTI = 0x4A21
SIGMA = 0.2
WORST_SHOWN = 5


def legal_codes():
    """(A, AL, K, N, E, mode) for every payload size at every level where K fits E."""
    codes = []
    for A in range(PAYLOAD_MIN, PAYLOAD_MAX + 1):
        for level in LEVELS:
            E = BITS_PER_CCE * level
            K, N, mode = polar.code_params(A, E)
            if K <= E:
                codes.append((A, level, K, N, E, mode))
    return codes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--costs", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lists", default="1,2,4,8")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lists = [int(x) for x in args.lists.split(",")]
    codes = legal_codes()

    # Cost every code from the model's schedule
    print(f"== {len(codes)} legal codes")
    costs = {}
    masks = set()
    for A, level, K, N, E, mode in codes:
        frozen = polar.frozen_mask(K, N, E)
        masks.add((N, frozen.tobytes()))
        costs[(A, level)] = [instruction_cycles(frozen, L) for L in lists]
    print(f"  {len(masks)} distinct frozen sets")
    for N in sorted({code[3] for code in codes}):
        modes = sorted({code[5] for code in codes if code[3] == N})
        count = sum(1 for code in codes if code[3] == N)
        print(f"  N={N:3d}: {count:3d} codes ({', '.join(modes)})")
    with open(args.costs, "w", encoding="ascii") as handle:
        handle.write("A AL K N E mode " + " ".join(f"L{L}" for L in lists) + "\n")
        for A, level, K, N, E, mode in codes:
            row = " ".join(str(x) for x in costs[(A, level)])
            handle.write(f"{A} {level} {K} {N} {E} {mode} {row}\n")
    for column, L in enumerate(lists):
        ranked = sorted(codes, key=lambda code: -costs[(code[0], code[1])][column])
        shown = ", ".join(f"A={c[0]} AL{c[1]} {costs[(c[0], c[1])][column]}"
                          for c in ranked[:WORST_SHOWN])
        print(f"  largest model bounds at L={L}: {shown}")

    # Decode every code at every list size, near noise-free so that each runs to its end
    writer = Writer(args.out)
    writer.verbose = False
    for A, level, K, N, E, mode in codes:
        frozen = polar.frozen_mask(K, N, E)
        code = polar.encode(polar.crc_attach(rng.integers(0, 2, A), RNTI), K, N, E)
        noisy = channel(rng, code, SIGMA)
        results = []
        for L in lists:
            llr_e = noisy
            llr_n = polar.rate_recover(llr_e, K, N, E)
            outcome = decoder.decode(llr_n, frozen, K, A, L, [(0, RNTI)])
            if outcome.result == "EARLY_STOP":
                llr_e = channel(rng, code, 0.0)
                outcome = None
            results.append(writer.trial(f"code_a{A}_al{level}_l{L}", A, E, L, [(0, RNTI)],
                                        llr_e=llr_e, outcome=outcome))
        print(f"  A={A:3d} AL{level:<2d} N={N:3d} {mode:11s} "
              + " ".join(f"L={L}:{result}" for L, result in zip(lists, results)))
    writer.close()
    print(f"wrote {writer.count} trials to {args.out}")


if __name__ == "__main__":
    main()
