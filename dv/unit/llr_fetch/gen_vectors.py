#!/usr/bin/env python3
"""Write LLR fetch vectors from the reference model.

The vector file is read by tb_llr_fetch_bench.sv. Every line is a keyword
and decimal fields:

  group tag mode beat_ready trial_ready groups duration interleaved bundle
        interleaver shift llr_base row_stride num_cces count known
  cand first_cce al_log2 runs
  run beat lane length
  end

A group is one occasion command: its candidates are sent as trials with the
group's tag and CORESET geometry, followed by one release-only trial. mode is
0 for pipelined trials with random gaps, 1 for trials sent one at a time with
no gaps, which are the ones measured, and 2 for pipelined trials during which
the unit is reset, dropping the rest of the group. beat_ready and
trial_ready are the percentages of cycles in which the testbench is ready
downstream. Each candidate is followed by its LLR addresses in transmit order
from plw_model.fetch.llr_addresses, as runs of consecutive LLRs: run beat lane
length covers lanes lane, lane + 1, ... of beat, beat + 1, .... known is 1
for a group of listed known-failing candidates.
"""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from plw_model import config, fetch  # noqa: E402

MAX_GROUPS = 45
MAX_SHIFT = 274
LEVELS_LOG2 = range(5)
MODE_PIPELINED = 0
MODE_SERIAL = 1
MODE_RESET = 2
MEASURED_AL16 = 24

# Candidates that fail for a reason listed in the known issues:
# (groups, duration, interleaved, bundle, interleaver, shift, llr_base, first_cce, al_log2)
KNOWN_FAILING = []


def bundle_sizes(duration, interleaved):
    if not interleaved:
        return (6,)
    return (2, 6) if duration < 3 else (3, 6)


def valid_interleaved(groups, duration, bundle, interleaver):
    return (6 * groups * duration) % (bundle * interleaver) == 0


def coreset(groups, duration, interleaved, bundle, interleaver, shift):
    return config.CoresetCfg(enable=True, num_groups=groups, duration=duration, interleaved=interleaved,
                             bundle_size=bundle, interleaver_size=interleaver, shift_index=shift)


def every_candidate(cs):
    """(first_cce, al_log2) of every aggregation-level-aligned position in the CORESET."""
    return [(level_start, al_log2) for al_log2 in LEVELS_LOG2
            for level_start in range(0, (cs.num_cces // (1 << al_log2)) * (1 << al_log2), 1 << al_log2)]


def interleaved_combos():
    """(duration, bundle, interleaver) of every interleaved CORESET the commit check accepts."""
    return [(duration, bundle, interleaver) for duration in (1, 2, 3)
            for bundle in bundle_sizes(duration, True) for interleaver in (2, 3, 6)]


def smallest_groups(duration, bundle, interleaver):
    return next(g for g in range(1, MAX_GROUPS + 1) if valid_interleaved(g, duration, bundle, interleaver))


def largest_groups(duration, bundle, interleaver):
    return next(g for g in range(MAX_GROUPS, 0, -1) if valid_interleaved(g, duration, bundle, interleaver))


def runs_of(cfg, cmd, first_cce, al_log2):
    """Model addresses of the candidate's LLRs in transmit order, as (beat, lane, length) runs."""
    addresses = np.array(fetch.llr_addresses(cfg, cmd, first_cce, al_log2), dtype=np.int64)
    assert len(addresses) == fetch.LLRS_PER_PRB * 6 * (1 << al_log2)
    positions = addresses[:, 0] * fetch.LLRS_PER_BEAT + addresses[:, 1]
    starts = np.flatnonzero(np.diff(positions, prepend=-2) != 1)
    lengths = np.diff(starts, append=len(positions))
    return [(int(positions[start]) // fetch.LLRS_PER_BEAT, int(positions[start]) % fetch.LLRS_PER_BEAT, int(length))
            for start, length in zip(starts, lengths)]


def wraps(cs, first_cce, al_log2):
    """Some of the candidate's interleaved bundles pass the CORESET end and wrap, and some do not.

    Coverage count only: the expected addresses come from the model.
    """
    if not cs.interleaved:
        return False
    per_cce = 6 // cs.bundle_size
    bundles = 6 * cs.num_groups * cs.duration // cs.bundle_size
    columns = bundles // cs.interleaver_size
    unwrapped = [(x % cs.interleaver_size) * columns + x // cs.interleaver_size + cs.shift_index
                 for x in range(first_cce * per_cce, (first_cce + (1 << al_log2)) * per_cce)]
    return any(value >= bundles for value in unwrapped) and any(value < bundles for value in unwrapped)


def covered_beats(cs, first_cce, al_log2):
    """Beats (relative to the first row) the model's addresses of a candidate touch."""
    beats = set()
    for symbol, prb in fetch.candidate_prbs(cs, first_cce, al_log2):
        first = prb * fetch.LLRS_PER_PRB
        last = first + fetch.LLRS_PER_PRB - 1
        row = symbol * cs.row_stride
        beats.update(range(row + first // fetch.LLRS_PER_BEAT, row + last // fetch.LLRS_PER_BEAT + 1))
    return beats


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.groups = 0
        self.candidates = 0
        self.tag = 0
        self.sections = {}
        self.wrapping = 0

    def group(self, section, cs, llr_base, cands, mode=MODE_PIPELINED, beat_ready=None, trial_ready=None,
              known=False):
        if beat_ready is None:
            beat_ready = self.rng.choice((100, 90, 70, 40))
        if trial_ready is None:
            trial_ready = self.rng.choice((100, 80, 50))
        footprint = llr_base + cs.duration * cs.row_stride
        assert 0 <= llr_base and footprint <= fetch.BUFFER_BEATS, (llr_base, footprint)
        self.lines.append(
            f"group {self.tag} {mode} {beat_ready} {trial_ready} {cs.num_groups} {cs.duration} "
            f"{int(cs.interleaved)} {cs.bundle_size} {cs.interleaver_size} {cs.shift_index} {llr_base} "
            f"{cs.row_stride} {cs.num_cces} {len(cands)} {int(known)}")
        cmd = config.Command(coreset=0, llr_base=llr_base)
        cfg = config.Config()
        cfg.coresets[0] = cs
        for first_cce, al_log2 in cands:
            assert first_cce % (1 << al_log2) == 0 and first_cce + (1 << al_log2) <= cs.num_cces
            self.wrapping += wraps(cs, first_cce, al_log2)
            runs = runs_of(cfg, cmd, first_cce, al_log2)
            self.lines.append(f"cand {first_cce} {al_log2} {len(runs)}")
            self.lines.extend(f"run {beat} {lane} {length}" for beat, lane, length in runs)
        self.tag = (self.tag + 1) % 256
        self.groups += 1
        self.candidates += len(cands)
        self.sections[section] = self.sections.get(section, 0) + len(cands)

    def random_base(self, cs):
        return self.rng.randint(1, fetch.BUFFER_BEATS - cs.duration * cs.row_stride)

    def write(self, path):
        with open(path, "w", encoding="ascii") as out:
            out.write("\n".join(self.lines))
            out.write("\nend\n")


def non_interleaved_sweep(writer):
    """Every candidate of non-interleaved CORESETs from 1 to 45 groups, with ignored fields randomized."""
    for groups in (1, 2, 3, 7, 16, 44, 45):
        for duration in (1, 2, 3):
            cs = coreset(groups, duration, False, 6, writer.rng.randint(0, 7), writer.rng.randint(0, 511))
            writer.group("non-interleaved, every candidate", cs, writer.random_base(cs), every_candidate(cs))


def cce_cover(cs):
    """Fewest aligned candidates, largest level first, that hold every CCE of the CORESET."""
    cands = []
    covered = set()
    for al_log2 in reversed(LEVELS_LOG2):
        for first_cce, level_log2 in every_candidate(cs):
            span = set(range(first_cce, first_cce + (1 << al_log2)))
            if level_log2 == al_log2 and not span & covered:
                cands.append((first_cce, al_log2))
                covered |= span
    assert len(covered) == cs.num_cces
    return cands


def small_shift_sweep(writer):
    """Every shift on the smallest CORESET of each interleaved geometry.

    Every fifth shift gets every candidate, the others a set of candidates
    that holds every CCE once.
    """
    for duration, bundle, interleaver in interleaved_combos():
        groups = smallest_groups(duration, bundle, interleaver)
        for shift in range(MAX_SHIFT + 1):
            cs = coreset(groups, duration, True, bundle, interleaver, shift)
            cands = every_candidate(cs) if shift % 5 == 0 else cce_cover(cs)
            writer.group("smallest interleaved, every shift", cs, writer.random_base(cs), cands)


def large_shift_sweep(writer):
    """Every shift on 45-group interleaved CORESETs: an AL16 on even shifts, a random lower level on odd ones."""
    for duration, bundle, interleaver in ((1, 2, 3), (2, 2, 6), (3, 3, 2), (2, 6, 2), (3, 6, 3)):
        groups = largest_groups(duration, bundle, interleaver)
        assert groups == MAX_GROUPS
        for shift in range(MAX_SHIFT + 1):
            cs = coreset(groups, duration, True, bundle, interleaver, shift)
            al_log2 = 4 if shift % 2 == 0 else writer.rng.randint(0, 3)
            level = 1 << al_log2
            first_cce = level * writer.rng.randrange(cs.num_cces // level)
            writer.group("45 groups, every shift", cs, writer.random_base(cs), [(first_cce, al_log2)])


def large_combo_sweep(writer):
    """Largest CORESET of every interleaved geometry: every AL16 and AL8, a sample of the rest."""
    for duration, bundle, interleaver in interleaved_combos():
        groups = largest_groups(duration, bundle, interleaver)
        cs = coreset(groups, duration, True, bundle, interleaver, writer.rng.randint(0, MAX_SHIFT))
        cands = [c for c in every_candidate(cs) if c[1] >= 3]
        lower = [c for c in every_candidate(cs) if c[1] < 3]
        cands += writer.rng.sample(lower, min(len(lower), 24))
        writer.rng.shuffle(cands)
        writer.group("largest interleaved, every geometry", cs, writer.random_base(cs), cands)


def buffer_edges(writer):
    """Footprints at the start and at the end of the buffer, on the largest CORESETs."""
    for duration, bundle, interleaver in ((3, 3, 6), (2, 2, 2), (1, 6, 3)):
        groups = largest_groups(duration, bundle, interleaver)
        cs = coreset(groups, duration, True, bundle, interleaver, writer.rng.randint(0, MAX_SHIFT))
        cands = [(start, 4) for start in range(0, cs.num_cces - 15, 16)] + [(cs.num_cces - 1, 0)]
        writer.group("buffer edges", cs, 0, cands)
        writer.group("buffer edges", cs, fetch.BUFFER_BEATS - duration * cs.row_stride, cands)


def prb_runs(cs, first_cce, al_log2):
    """Runs of adjacent PRBs in the candidate's symbol rows."""
    pairs = fetch.candidate_prbs(cs, first_cce, al_log2)
    return sum(1 for i, (symbol, prb) in enumerate(pairs) if i == 0 or pairs[i - 1] != (symbol, prb - 1))


def measured_al16(writer):
    """AL16 candidates with the most covered beats or PRB runs, one at a time with no backpressure."""
    ranked = []
    for duration in (1, 2, 3):
        shapes = [(False, 6, 0)] + [(True, b, r) for d, b, r in interleaved_combos() if d == duration]
        for interleaved, bundle, interleaver in shapes:
            groups = largest_groups(duration, bundle, interleaver) if interleaved else MAX_GROUPS
            shifts = range(0, MAX_SHIFT + 1, 7) if interleaved else (0,)
            for shift in shifts:
                cs = coreset(groups, duration, interleaved, bundle, interleaver, shift)
                for start in range(0, cs.num_cces - 15, 16):
                    ranked.append((len(covered_beats(cs, start, 4)), prb_runs(cs, start, 4), cs, start))
    by_beats = sorted(ranked, key=lambda item: -item[0])
    by_runs = sorted(ranked, key=lambda item: -item[1])
    chosen = by_beats[:MEASURED_AL16 // 2]
    chosen += [item for item in by_runs if item not in chosen][:MEASURED_AL16 - len(chosen)]
    chosen += [item for item in ranked if not item[2].interleaved and item[3] == 0]
    print(f"gen_vectors: most beats covered by an AL16 candidate in the model: {by_beats[0][0]}, "
          f"most PRB runs: {by_runs[0][1]} (of {len(ranked)} AL16 candidates ranked)")
    for _, _, cs, start in chosen:
        writer.group("AL16 measured", cs, writer.random_base(cs), [(start, 4)], mode=MODE_SERIAL,
                     beat_ready=100, trial_ready=100)


def random_groups(writer, count):
    """Random geometry, shift, base and candidates."""
    for _ in range(count):
        interleaved = writer.rng.random() < 0.75
        duration = writer.rng.randint(1, 3)
        bundle = writer.rng.choice(bundle_sizes(duration, interleaved))
        interleaver = writer.rng.choice((2, 3, 6)) if interleaved else writer.rng.randint(0, 7)
        while True:
            groups = writer.rng.choice((writer.rng.randint(1, MAX_GROUPS), writer.rng.randint(40, MAX_GROUPS)))
            if not interleaved or valid_interleaved(groups, duration, bundle, interleaver):
                break
        shift = writer.rng.randint(0, MAX_SHIFT if interleaved else 511)
        cs = coreset(groups, duration, interleaved, bundle, interleaver, shift)
        allowed = every_candidate(cs)
        cands = [writer.rng.choice(allowed) for _ in range(writer.rng.randint(1, 10))]
        # Commands that read nothing still get their release
        if writer.rng.random() < 0.1:
            cands = []
        writer.group("random", cs, writer.random_base(cs), cands)


def reset_groups(writer, count):
    """Groups of large candidates during which the unit is reset."""
    for _ in range(count):
        duration, bundle, interleaver = writer.rng.choice(interleaved_combos())
        cs = coreset(largest_groups(duration, bundle, interleaver), duration, True, bundle, interleaver,
                     writer.rng.randint(0, MAX_SHIFT))
        cands = [(16 * writer.rng.randrange(cs.num_cces // 16), 4) for _ in range(3)]
        writer.group("reset in mid-traffic", cs, writer.random_base(cs), cands, mode=MODE_RESET)
        cs = coreset(writer.rng.randint(1, MAX_GROUPS), duration, False, 6, 0, 0)
        writer.group("after a reset", cs, writer.random_base(cs), writer.rng.sample(every_candidate(cs), 1))


def known_failing(writer):
    for groups, duration, interleaved, bundle, interleaver, shift, llr_base, first_cce, al_log2 in KNOWN_FAILING:
        cs = coreset(groups, duration, interleaved, bundle, interleaver, shift)
        writer.group("known failing", cs, llr_base, [(first_cce, al_log2)], mode=MODE_SERIAL, beat_ready=100,
                     trial_ready=100, known=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--random", type=int, default=400, help="random groups")
    parser.add_argument("--sections", default="all", help="'all' or 'sample' (measured and random groups only)")
    args = parser.parse_args()

    writer = Writer(random.Random(args.seed))
    measured_al16(writer)
    if args.sections == "all":
        non_interleaved_sweep(writer)
        buffer_edges(writer)
        large_combo_sweep(writer)
        large_shift_sweep(writer)
        small_shift_sweep(writer)
    random_groups(writer, args.random)
    reset_groups(writer, 8)
    known_failing(writer)
    writer.write(args.out)
    for section, count in writer.sections.items():
        print(f"gen_vectors: {section}: {count} candidates")
    print(f"gen_vectors: {writer.wrapping} candidates have interleaved bundles on both sides of the CORESET end")
    print(f"gen_vectors: wrote {writer.groups} groups, {writer.candidates} candidates to {args.out}")


if __name__ == "__main__":
    main()
