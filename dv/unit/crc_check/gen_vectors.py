#!/usr/bin/env python3
"""Write CRC check trials, as list decisions, with their expected outcomes from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from plw_model import decoder, polar  # noqa: E402

LIST_MAX = 8
LANES = 16
NUM_RNTIS = 8
RESULT_CODE = {"HIT": 0, "CRC_FAIL": 1, "EARLY_STOP": 2}


def rnti_set(rng, shared_high):
    """Eight RNTI entries and a candidate mask; shared_high makes the masked values agree above bit 7."""
    values = [int(v) for v in rng.integers(1, 1 << 16, NUM_RNTIS)]
    mask = int(rng.integers(1, 1 << NUM_RNTIS))
    if shared_high:
        high = values[0] & 0xFF00
        values = [high | (v & 0xFF) for v in values]
    return values, mask


def trial(rng, label, A, L, paths_passing, corrupt, starve):
    """One trial: the true path, copies for the other RNTIs, corrupted paths, all permuted."""
    K = A + 24
    values, mask = rnti_set(rng, shared_high=bool(rng.integers(0, 2)))
    members = [r for r in range(NUM_RNTIS) if mask >> r & 1]
    pattern = polar.interleaver(K)

    # Make each path's bits in decode order
    rows = []
    for p in range(L):
        payload = rng.integers(0, 2, A)
        if p < paths_passing:
            rnti = values[members[int(rng.integers(0, len(members)))]]
        else:
            rnti = int(rng.integers(0, 1 << 16))
        coded = polar.crc_attach(payload, rnti)
        bits = coded[pattern].astype(np.int64)
        if p >= paths_passing and corrupt:
            for position in rng.choice(K, size=int(rng.integers(1, 4)), replace=False):
                bits[position] ^= 1
        rows.append(bits)
    order = rng.permutation(L)
    final = np.array([rows[i] for i in order])

    # Grow the list from one path, then replay the bits in chunks of up to a lane row
    steps = []
    events = []
    if L > 1:
        parents = [0] * L
        steps.append(("perm", parents))
        events.append(("P", L, parents))
    k = 0
    while k < K:
        count = min(K - k, int(rng.integers(1, LANES + 1)))
        chunk = final[:, k:k + count].copy()
        steps.append(("bits", chunk))
        events.append(("B", k, chunk))
        k += count
        if L > 1 and k < K and rng.random() < 0.2:
            # Swap two paths' futures through a permutation and its inverse
            swap = list(range(L))
            a, b = rng.choice(L, size=2, replace=False)
            swap[a], swap[b] = int(b), int(a)
            steps.append(("perm", swap))
            events.append(("P", L, swap))
            final[[a, b]] = final[[b, a]]
    outcome = decoder.check_decisions(K, A, [(r, values[r]) for r in members], steps)
    winner = outcome.path if outcome.result == "HIT" else 0
    rnti_idx = outcome.rnti_idx if outcome.result == "HIT" else 0
    return dict(label=label, A=A, K=K, L=L, mask=mask, values=values, events=events, pattern=pattern,
                result=RESULT_CODE[outcome.result], winner=winner, rnti_idx=rnti_idx, starve=starve)


def write(path, trials):
    with open(path, "w", encoding="ascii") as handle:
        for t in trials:
            handle.write(f"T {t['label']} {t['A']} {t['K']} {t['L']} {t['mask']} "
                         + " ".join(str(v) for v in t["values"])
                         + f" {t['result']} {t['winner']} {t['rnti_idx']} {int(t['starve'])}"
                         + f" {len(t['events'])}\n")
            handle.write("I " + " ".join(str(int(p)) for p in t["pattern"]) + "\n")
            for event in t["events"]:
                if event[0] == "P":
                    parents = list(event[2]) + [0] * (LIST_MAX - len(event[2]))
                    handle.write(f"P {event[1]} " + " ".join(str(int(p)) for p in parents) + "\n")
                else:
                    _, start, chunk = event
                    words = []
                    for p in range(LIST_MAX):
                        word = 0
                        if p < chunk.shape[0]:
                            for lane, bit in enumerate(chunk[p]):
                                word |= int(bit) << lane
                        words.append(f"{word:04x}")
                    handle.write(f"B {start} {chunk.shape[1]} " + " ".join(words) + "\n")
            handle.write("F\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=24)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Directed trials first, then random ones
    trials = []
    for A in (12, 40, 140):
        for L in (1, 2, 4, 8):
            trials.append(trial(rng, f"hit_A{A}_L{L}", A, L, 1, True, True))
    trials.append(trial(rng, "two_passing_L4", 64, 4, 2, True, True))
    trials.append(trial(rng, "two_passing_L8", 100, 8, 2, True, False))
    trials.append(trial(rng, "all_fail_L2", 40, 2, 0, True, True))
    trials.append(trial(rng, "all_fail_L8", 140, 8, 0, True, False))
    trials.append(trial(rng, "wrong_rnti_L1", 24, 1, 0, False, True))
    trials.append(trial(rng, "wrong_rnti_L4", 80, 4, 0, False, True))
    for i in range(args.random):
        A = int(rng.integers(12, 141))
        L = int(rng.choice([1, 2, 4, 8]))
        passing = int(rng.integers(0, min(L, 3) + 1))
        trials.append(trial(rng, f"random_{i}", A, L, passing, bool(rng.integers(0, 2)),
                            bool(rng.integers(0, 2))))
    write(args.out, trials)
    hits = sum(1 for t in trials if t["result"] == 0)
    print(f"wrote {len(trials)} trials ({hits} hits) to {args.out}")


if __name__ == "__main__":
    sys.exit(main())
