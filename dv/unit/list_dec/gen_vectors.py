#!/usr/bin/env python3
"""Write decoder trial vectors and their expected outcomes from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from plw_model import decoder, polar  # noqa: E402

N_MAX = 512
K_MAX = 164
NUM_RNTIS = 8
LLR_SCALE = 16
RESULT_CODE = {"HIT": 0, "CRC_FAIL": 1, "EARLY_STOP": 2, "ABORTED": 3}
STEP_F, STEP_G, END = "F", "G", "END"
OP_CODE = {STEP_F: 0, STEP_G: 1, decoder.RATE0: 2, decoder.RATE1: 3, decoder.REPETITION: 4,
           decoder.SPC: 5, END: 6}


def quantize(samples, scale=LLR_SCALE):
    return np.clip(np.rint(samples * scale), -127, 127).astype(int)


def channel(rng, code_bits, sigma, scale=LLR_SCALE):
    symbols = 1.0 - 2.0 * np.asarray(code_bits, dtype=float)
    return quantize(symbols + sigma * rng.standard_normal(symbols.size), scale)


def pack(values, width, count):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    digits = (width * count + 3) // 4
    return format(word, f"0{digits}x")


class Writer:
    def __init__(self, path):
        self.handle = open(path, "w", encoding="ascii")
        self.count = 0
        self.tag = 0
        self.verbose = True

    def trial(self, label, A, E, L, rntis, llr_e=None, llr_n=None, tag=None,
              abort_delay=0, expect_abort=False, mother=None, bank=0, abort_bank=None,
              retire=True, outcome=None, frozen=None, abort_at_stop=False):
        K, N, mode = polar.code_params(A, E)
        if mother is not None:
            N, mode = mother, "direct"
        if frozen is None:
            frozen = polar.frozen_mask(K, N, E)
        else:
            mode = "own mask"
        if llr_n is None:
            llr_n = polar.rate_recover(llr_e, K, N, E)
        llr_n = np.asarray(llr_n, dtype=int)
        if tag is None:
            self.tag = (self.tag + 1) % 256
            tag = self.tag
        # Selections and the final list are compared only for trials that run to the end, which
        # includes a trial whose abort marks the other bank
        selections = -1
        runs_to_end = abort_delay == 0 or abort_delay > 0 and abort_bank not in (None, bank)
        final = []
        if expect_abort:
            result, rnti_idx, metric, bits = "ABORTED", 0, 0, np.zeros(K, dtype=int)
        else:
            if outcome is None:
                outcome = decoder.decode(llr_n, frozen, K, A, L, rntis)
            result = outcome.result
            if result != "EARLY_STOP" and runs_to_end:
                selections = outcome.selections
                final = list(zip(outcome.final_metrics, outcome.final_bits))
            if result == "HIT":
                rnti_idx, metric, bits = outcome.rnti_idx, outcome.metric, outcome.bits
            else:
                rnti_idx, metric, bits = 0, 0, np.zeros(K, dtype=int)
        mask = 0
        values = [0] * NUM_RNTIS
        for index, value in rntis:
            mask |= 1 << index
            values[index] = value
        frozen_bits = list(frozen) + [1] * (N_MAX - N)
        pi = list(polar.interleaver(K)) + [0] * (K_MAX - K)
        llr = list(llr_n) + [0] * (N_MAX - N)
        if abort_bank is None:
            abort_bank = bank
        fields = [label, tag, self.count % 128, A, K, N.bit_length() - 1, L.bit_length() - 1,
                  mask] + values + [abort_delay, bank, abort_bank, int(retire),
                                    int(abort_at_stop), RESULT_CODE[result], rnti_idx, metric,
                                    selections]
        line = " ".join(str(x) for x in fields)
        self.handle.write(f"T {line}\n")
        self.handle.write(f"F {pack(frozen_bits, 1, N_MAX)}\n")
        self.handle.write(f"P {pack(pi, 8, K_MAX)}\n")
        self.handle.write(f"L {pack(llr, 8, N_MAX)}\n")
        stream = instruction_stream(frozen)
        words = " ".join(" ".join(str(x) for x in instruction) for instruction in stream)
        self.handle.write(f"S {instruction_cycles(frozen, L)} {len(stream)} {words}\n")
        metrics = " ".join(str(int(metric)) for metric, _ in final)
        words = " ".join(pack(path_bits, 1, K_MAX) for _, path_bits in final)
        self.handle.write(f"Q {len(final)} {metrics} {words}\n")
        self.handle.write(f"B {pack(bits, 1, K_MAX)}\n")
        self.count += 1
        if self.verbose:
            print(f"  {label:28s} A={A:3d} E={E:4d} N={N:3d} {mode:11s} L={L} -> {result}")
        return result

    def close(self):
        self.handle.close()


def instruction_cycles(frozen, L):
    """Sum of the instruction costs of the decoder specification over one schedule.

    Adds the trial start and the walker's first cycle (2) and the end
    instruction (3); the cycles in which the CRC check holds the decoder are
    not included.
    """
    N = len(frozen)
    n = N.bit_length() - 1
    total = 2 + 3
    for kind, offset, size in decoder.schedule(frozen, L).nodes:
        stage = size.bit_length() - 1
        if kind == decoder.SPLIT:
            step = N // 16 + 2 if stage == n else 1 + max(1, (size // 2) // 16)
            total += 2 * step
            continue
        selections = {decoder.REPETITION: 1, decoder.RATE1: min(L - 1, size),
                      decoder.SPC: max(min(L, size) - 1, 0)}.get(kind, 0)
        following = offset + size
        up = (following & -following).bit_length() - 1
        node_end = 1 << (up - 4) if following < N and up > 4 else 1
        total += 4 + max(1, size // 16) + 3 * selections + node_end
    return total


def instruction_stream(frozen):
    """Walker instructions of the model's schedule as (op, stage, up stage, last, first bit).

    A field that the decoder does not use is -1 and is not compared: the return
    stage, last flag and first bit of an f or g step, the return stage of the last
    node, and all but the last flag of the end instruction.
    """
    N = len(frozen)
    nodes = decoder.schedule(frozen, 1).nodes
    info_before = np.concatenate([[0], np.cumsum(~np.asarray(frozen, dtype=bool))])
    stream = []

    def emit(index):
        kind, offset, size = nodes[index]
        stage = size.bit_length() - 1
        if kind == decoder.SPLIT:
            stream.append((OP_CODE[STEP_F], stage - 1, -1, -1, -1))
            index = emit(index + 1)
            stream.append((OP_CODE[STEP_G], stage - 1, -1, -1, -1))
            return emit(index)
        following = offset + size
        last = following == N
        up = -1 if last else (following & -following).bit_length() - 1
        stream.append((OP_CODE[kind], stage, up, int(last), int(info_before[offset])))
        return index + 1

    emit(0)
    stream.append((OP_CODE[END], -1, -1, 1, -1))
    return stream


def code_table():
    """First (A, AL) found for every (N, mode)."""
    table = {}
    for A in (12, 20, 28, 40, 56, 70, 90, 110, 140):
        for al in (1, 2, 4, 8, 16):
            E = 108 * al
            if A + 24 > E:
                continue
            _, N, mode = polar.code_params(A, E)
            table.setdefault((N, mode), (A, E))
    return table


def coded_trial(writer, rng, label, A, E, L, sigma, rntis, which, mother=None, rntis_seen=None):
    K, N, _ = polar.code_params(A, E)
    if mother is not None:
        N = mother
    payload = rng.integers(0, 2, A)
    bits = polar.crc_attach(payload, rntis[which][1])
    code = polar.encode(bits, K, N, E)
    if rntis_seen is not None:
        rntis = rntis_seen
    return writer.trial(label, A, E, L, rntis, llr_e=channel(rng, code, sigma), mother=mother)


def random_trial(writer, rng, label, L):
    """Random size, list, RNTI set, noise and LLR scale, to reach ties and clipping."""
    while True:
        A = int(rng.integers(12, 141))
        E = 108 * int(rng.choice([1, 2, 4, 8, 16]))
        if A + 24 <= E:
            break
    K, N, _ = polar.code_params(A, E)
    count = int(rng.integers(1, 5))
    entries = sorted(int(x) for x in rng.choice(8, count, replace=False))
    rntis = [(index, int(rng.integers(0, 1 << 16))) for index in entries]
    which = int(rng.integers(0, count))
    sigma = float(rng.choice([0.3, 0.6, 0.8, 1.0, 1.3]))
    scale = float(rng.choice([1.5, 4, 16, 60]))
    payload = rng.integers(0, 2, A)
    code = polar.encode(polar.crc_attach(payload, rntis[which][1]), K, N, E)
    return writer.trial(label, A, E, L, rntis, llr_e=channel(rng, code, sigma, scale))


def two_path_trial(writer, rng, label, A, E, L):
    """Mix two codewords with the same payload under two RNTIs that differ in one bit."""
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    for _ in range(200):
        payload = rng.integers(0, 2, A)
        first = int(rng.integers(1, 1 << 16))
        second = first ^ (1 << int(rng.integers(0, 16)))
        code_a = polar.encode(polar.crc_attach(payload, first), K, N, E)
        code_b = polar.encode(polar.crc_attach(payload, second), K, N, E)
        llr_e = channel(rng, code_a, 0.3)
        differ = code_a != code_b
        llr_e[differ] = rng.integers(-2, 3, int(differ.sum()))
        llr_n = polar.rate_recover(llr_e, K, N, E)
        hit_a = decoder.decode(llr_n, frozen, K, A, L, [(1, first)]).result == "HIT"
        hit_b = decoder.decode(llr_n, frozen, K, A, L, [(3, second)]).result == "HIT"
        if hit_a and hit_b:
            return writer.trial(label, A, E, L, [(1, first), (3, second)], llr_n=llr_n)
    raise RuntimeError(f"no two-path trial found for {label}")


def tie_trials(writer, rng, L):
    """LLRs of very few magnitudes, so that nearly every rank and metric compare is a tie."""
    rntis = [(0, 0x4A21), (6, 0x4A20)]
    for A, E in ((40, 216), (140, 1728)):
        K, N, _ = polar.code_params(A, E)
        writer.trial(f"l{L}_ties_zero_a{A}", A, E, L, rntis, llr_n=np.zeros(N, dtype=int))
        code = polar.encode(polar.crc_attach(rng.integers(0, 2, A), rntis[0][1]), K, N, E)
        signs = 1 - 2 * np.asarray(code, dtype=int)
        writer.trial(f"l{L}_ties_unit_a{A}", A, E, L, rntis, llr_e=signs)
        # Erase an eighth of a full-scale codeword
        llr_e = 127 * signs
        llr_e[rng.choice(E, E // 8, replace=False)] = 0
        writer.trial(f"l{L}_ties_erased_a{A}", A, E, L, rntis, llr_e=llr_e)


def saturated_trial(writer, rng, label, L):
    """Full-scale LLRs with 36 of them wrong, kept when the winner shares the list with a
    path whose metric is clipped at 4,095."""
    A, E = 56, 432
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    rntis = [(2, 0x4A21)]
    for _ in range(400):
        payload = rng.integers(0, 2, A)
        code = polar.encode(polar.crc_attach(payload, rntis[0][1]), K, N, E)
        llr_e = 127 * (1 - 2 * np.asarray(code, dtype=int))
        wrong = rng.choice(E, 36, replace=False)
        llr_e[wrong] = -llr_e[wrong]
        llr_n = polar.rate_recover(llr_e, K, N, E)
        outcome = decoder.decode(llr_n, frozen, K, A, L, rntis)
        if outcome.result == "HIT" and (outcome.final_metrics == decoder.PM_MAX).any():
            return writer.trial(label, A, E, L, rntis, llr_n=llr_n, outcome=outcome)
    raise RuntimeError(f"no saturated trial found for {label}")


def node_mask(rng, N, K):
    """Frozen mask of K information bits, built from blocks of every special node pattern
    at sizes 1 to 32 and random blocks."""
    mask = np.ones(N, dtype=bool)
    while int((~mask).sum()) < K:
        size = 1 << int(rng.integers(0, 6))
        start = size * int(rng.integers(0, N // size))
        block = np.ones(size, dtype=bool)
        pattern = int(rng.integers(0, 4))
        if pattern == 0:
            block[:] = False
        elif pattern == 1:
            block[-1] = False
        elif pattern == 2:
            block[1:] = False
        else:
            block = rng.integers(0, 2, size).astype(bool)
        mask[start:start + size] = block
    info = np.flatnonzero(~mask)
    mask[rng.choice(info, info.size - K, replace=False)] = True
    return mask


def mask_trial(writer, rng, label, L):
    """Codeword on a frozen mask of its own, outside the legal codes, so that the walker
    meets each node type at every size and position that the node rules allow."""
    N = int(rng.choice([64, 128, 256, 512]))
    A = int(rng.integers(12, min(140, N - 24) + 1))
    K = A + 24
    frozen = node_mask(rng, N, K)
    rntis = [(0, 0x4A21), (5, 0x0F0F)]
    c_bits = polar.crc_attach(rng.integers(0, 2, A), rntis[int(rng.integers(0, 2))][1])
    u = np.zeros(N, dtype=int)
    u[np.flatnonzero(~frozen)] = c_bits[polar.interleaver(K)]
    sigma = float(rng.choice([0.2, 0.5, 0.8]))
    llr_n = channel(rng, polar.polar_transform(u), sigma)
    return writer.trial(label, A, N, L, rntis, llr_n=llr_n, mother=N, frozen=frozen)


def abort_at_stop_trials(writer, rng, L, A, E, rntis):
    """Noise-only candidate that the model ends early, run once unaborted, which the
    testbench times, and once more with its bank marked in the cycle of that early stop."""
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    for _ in range(50):
        llr_n = polar.rate_recover(quantize(rng.standard_normal(E) * 1.5), K, N, E)
        if decoder.decode(llr_n, frozen, K, A, L, rntis).result == "EARLY_STOP":
            break
    else:
        raise RuntimeError(f"no early stop found for A={A} E={E} L={L}")
    writer.trial(f"stop_timing_l{L}_a{A}", A, E, L, rntis, llr_n=llr_n)
    writer.trial(f"abort_at_stop_l{L}_a{A}", A, E, L, rntis, llr_n=llr_n, expect_abort=True,
                 abort_at_stop=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lists", default="1,2,4,8")
    parser.add_argument("--random", type=int, default=24)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lists = [int(x) for x in args.lists.split(",")]
    writer = Writer(args.out)
    table = code_table()
    single = [(0, 0x4A21)]
    several = [(0, 0x1111), (2, 0xBEEF), (5, 0x0C0A), (7, 0x7FFE)]

    for L in lists:
        print(f"== list size {L}")
        # N = 64 is below every rate-matched size, so it is built directly
        coded_trial(writer, rng, f"l{L}_n64_direct", 12, 64, L, 0.4, single, 0, mother=64)
        for (N, mode), (A, E) in sorted(table.items()):
            coded_trial(writer, rng, f"l{L}_n{N}_{mode}", A, E, L, 0.5, single, 0)
            coded_trial(writer, rng, f"l{L}_n{N}_{mode}_noisy", A, E, L, 1.0, several, 2)
        for A, al in ((12, 1), (140, 16), (40, 2)):
            E = 108 * al
            K, N, _ = polar.code_params(A, E)
            writer.trial(f"l{L}_noise_a{A}", A, E, L, several,
                         llr_e=quantize(rng.standard_normal(E) * 1.5))
        coded_trial(writer, rng, f"l{L}_rntis", 40, 432, L, 0.6, several, 3)
        # Sent with an RNTI outside the set, which agrees with it on every checked bit
        sent = 0x5A5A
        unmatched = [(1, sent ^ 0xF000), (4, sent ^ 0x000F)]
        coded_trial(writer, rng, f"l{L}_unlisted_rnti", 56, 864, L, 0.4,
                    unmatched + [(6, sent)], 2, rntis_seen=unmatched)
        # Sent RNTI differs from the only listed one in bits that the list has at zero
        coded_trial(writer, rng, f"l{L}_rnti_zero_bits", 20, 216, L, 0.4,
                    [(0, 0x0000), (1, 0x00FF)], 1, rntis_seen=[(0, 0x0000)])
        if L > 1:
            two_path_trial(writer, rng, f"l{L}_two_paths", 12, 108, L)
        tie_trials(writer, rng, L)
        if L > 1:
            saturated_trial(writer, rng, f"l{L}_saturated", L)
        for index in range(4):
            mask_trial(writer, rng, f"l{L}_own_mask_{index}", L)
        coded_trial(writer, rng, f"l{L}_worst", 140, 1728, L, 0.6, single, 0)
        K, N, _ = polar.code_params(140, 1728)
        counts = decoder.schedule(polar.frozen_mask(K, N, 1728), L).counts
        print(f"  worst-trial schedule at L={L}: {counts}")
        frozen = polar.frozen_mask(K, N, 1728)
        print(f"  worst-trial instruction costs at L={L}: {instruction_cycles(frozen, L)} cycles")

    print("== random")
    for index in range(args.random):
        L = lists[index % len(lists)]
        random_trial(writer, rng, f"random_{index}_l{L}", L)

    print("== reset and abort")
    L = lists[-1]
    for label in ("reset_mid", "after_reset"):
        K, N, _ = polar.code_params(140, 1728)
        payload = rng.integers(0, 2, 140)
        code = polar.encode(polar.crc_attach(payload, 0x4A21), K, N, 1728)
        writer.trial(label, 140, 1728, L, single, llr_e=channel(rng, code, 0.5),
                     abort_delay=-250 if label == "reset_mid" else 0)
    # Every trial shares one tag, and the abort marks the command's bank until it retires.
    # Command 0 is aborted mid-trial, its next trial stops at once, and the younger command
    # in bank 1 decodes in full, also when bank 0 is marked during its trial.
    payload_tag = 200
    for label, bank, abort_bank, delay, expect, retire in (
            ("abort_mid", 0, 0, 300, True, False),
            ("abort_same_command", 0, 0, 0, True, False),
            ("abort_shared_tag", 1, 1, 0, False, True),
            ("abort_other_bank", 1, 0, 300, False, True),
            ("abort_bank_reused", 0, 0, 0, False, True)):
        K, N, _ = polar.code_params(140, 1728)
        payload = rng.integers(0, 2, 140)
        code = polar.encode(polar.crc_attach(payload, 0x4A21), K, N, 1728)
        writer.trial(label, 140, 1728, L, single, llr_e=channel(rng, code, 0.5),
                     tag=payload_tag, abort_delay=delay, expect_abort=expect, bank=bank,
                     abort_bank=abort_bank, retire=retire)
    coded_trial(writer, rng, "abort_next_tag", 140, 1728, L, 0.5, single, 0)

    # Abort marks that rise in the cycle of the early stop
    for L, A, al in ((lists[-1], 140, 16), (lists[0], 40, 2)):
        abort_at_stop_trials(writer, rng, L, A, 108 * al, several)
    writer.close()
    print(f"wrote {writer.count} trials to {args.out}")


if __name__ == "__main__":
    main()
