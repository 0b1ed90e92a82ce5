# Top-level test scenario and vector files

import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from plw_model import candidates, fetch, polar, scramble  # noqa: E402
from plw_model.block import check_config  # noqa: E402
from plw_model.config import (CellCfg, ClassCfg, Command, Config, CoresetCfg,  # noqa: E402,F401
                              FieldCfg, RntiCfg, SearchSpaceCfg, SsCellCfg, WakeCfg)

# Register map
ID = 0x000
CTRL = 0x004
STATUS = 0x008
INT_STATUS = 0x00C
INT_ENABLE = 0x010
CFG_ERROR = 0x014
LLR_RELEASE = 0x018
QUEUE_STATUS = 0x01C
CMD0 = 0x020
CMD1 = 0x024
CMD_PUSH = 0x02C
RING_BASE = 0x040
RING_SIZE = 0x044
RING_RD_PTR = 0x048
RING_WR_PTR = 0x04C
AXI_ERROR = 0x050
CLK_CTRL = 0x054
CNT_OCCASIONS = 0x060
CNT_TRIALS = 0x064
CNT_HITS = 0x068
CNT_DECISIONS = 0x06C
GLOBAL = 0x100
C_RNTI = 0x104
WAKE_CTRL = 0x108

# Condition key_high of a value bounded only below, by observation key
NO_HIGH_KEY = -2

CTRL_COMMIT = 1 << 0
CTRL_FLUSH = 1 << 1
CTRL_ABORT = 1 << 2
CTRL_AXI_ERROR_CLEAR = 1 << 3

INT_OCC_DONE = 1 << 0
INT_LLR_RELEASE = 1 << 1
INT_QUEUE_OVERFLOW = 1 << 2
INT_CFG_ERROR = 1 << 3
INT_AXI_ERROR = 1 << 4
INT_RING_FULL = 1 << 5
INT_WAKE = 1 << 6

REC_DCI = 1
REC_SUMMARY = 2
STATUS_OK = 0
STATUS_CMD_ERROR = 1
STATUS_FLUSHED = 2
STATUS_ABORTED = 3

AXI_SLVERR = 2
AXI_DECERR = 3

GLOBAL_CORES_SHIFT = 28
GLOBAL_CORES_MASK = 3 << GLOBAL_CORES_SHIFT

# Largest list size, occasion queue depth and decoder cores of the build that runs the vectors,
# unless a case sets its own list size, and the GLOBAL.CORES that the cases write
BUILD_LIST_MAX = 8
BUILD_QUEUE_DEPTH = 8
BUILD_DEC_CORES = 2
BUILD_CORES = 2

# Channel model: unit-amplitude BPSK, LLR = 96 x received value, clipped to 8 bits
LLR_SCALE = 96.0
NOISE_SIGMA = 0.35


def cs_cfg(p):
    return 0x140 + 16 * p


def ss_cfg(s):
    return 0x200 + 16 * s


def ss_classes(s):
    return 0x208 + 16 * s


def cell_reg(c):
    return 0x110 + 4 * c


def ss_cell_cfg(s, c):
    return 0x600 + 32 * s + 8 * c


def ss_cell_counts(s, c):
    return ss_cell_cfg(s, c) + 4


def class_cfg(c):
    return 0x400 + 32 * c


def class_cif(c):
    return class_cfg(c) + 20


def rnti_reg(r):
    return 0x380 + 4 * r


def summary_words(tag, status=STATUS_OK, error=0, epoch=0, slot=0, raw=0, decoded=0, hits=0,
                  window_tag=0, wake=False, last=False, dispositions=(), cell_mask=1):
    """Summary record words, laid out as in the interface specification."""
    word0 = (REC_SUMMARY | (tag & 0xFF) << 8 | (status & 3) << 16 | (error & 0xF) << 20
             | (epoch & 0xFF) << 24 | (slot & 0x7F) << 32 | (raw & 0x7F) << 40
             | (decoded & 0x7F) << 48 | (hits & 0x7F) << 56)
    word1 = (window_tag & 0xFF) | int(wake) << 8 | int(last) << 9 | (cell_mask & 0xF) << 12
    words = [word0, word1] + [0] * 6
    for i, disposition in enumerate(dispositions):
        words[2 + i // 16] |= (disposition & 0xF) << (4 * (i % 16))
    return words


def matching(occasion, ss=None, al=None, m=None, cls=None, cell=None):
    return [c.raw_idx for c in occasion.candidates
            if c.kind == candidates.NORMAL and (ss is None or c.ss_idx == ss)
            and (al is None or c.level == al) and (m is None or c.m == m)
            and (cls is None or c.size_class == cls) and (cell is None or c.cell == cell)]


def find(occasion, ss=None, al=None, m=None, cls=None, cell=None):
    """Raw index of the one non-duplicate feasible candidate that matches."""
    found = matching(occasion, ss, al, m, cls, cell)
    if len(found) != 1:
        raise ValueError(f"{len(found)} candidates match ss={ss} al={al} m={m} class={cls} "
                         f"cell={cell}")
    return found[0]


def cce_span(occasion, raw_idx):
    cand = occasion.candidates[raw_idx]
    return set(range(cand.first_cce, cand.first_cce + cand.level))


class Segment:
    def __init__(self, prefix=False):
        self.prefix = prefix
        self.records = []
        self.decisions = []
        self.releases = []
        self.cores = {}


class Scenario:
    """A program for the testbench and the outputs it must produce."""

    def __init__(self, name, seed=1, model=True, list_max=None, cores=True):
        """cores=True runs the case at the GLOBAL.CORES of the build's vectors: every GLOBAL
        write whose CORES field is 1 writes that count instead. A case that sets the field
        itself passes cores=False."""
        self.name = name
        self.list_max = BUILD_LIST_MAX if list_max is None else list_max
        self.queue_depth = BUILD_QUEUE_DEPTH
        self.dec_cores = BUILD_DEC_CORES
        self.cores = BUILD_CORES if cores else None
        if self.cores is not None and not 1 <= self.cores <= self.dec_cores:
            raise ValueError(f"{self.cores} cores on a build with DEC_CORES {self.dec_cores}")
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.images = {}
        self.segments = [Segment()]
        self.fill_groups = 0
        self.queued = 0
        self.fills = []
        self.trial_bases = {}
        self.alternatives = {}
        self.conditions = {}
        self.sides = {}
        self.record_sides = {}
        self.model = None
        if model:
            from plw_model_adapter import ModelBlock
            self.model = ModelBlock(self.list_max, self.queue_depth, self.dec_cores)
        self.op(f"listmax {self.list_max}")
        self.op(f"queuedepth {self.queue_depth}")
        self.op(f"cores {self.dec_cores} {self.cores or 0}")

    # Program operations
    def op(self, text):
        self.lines.append(text)

    def say(self, text):
        self.op(f"say {text}")

    def write(self, addr, data, strb=0xF, err=None, **observed):
        """APB write; err is the expected PSLVERR (from the model when None)."""
        if (addr == GLOBAL and self.cores is not None and strb & 8
                and data & GLOBAL_CORES_MASK == 1 << GLOBAL_CORES_SHIFT):
            data = data & ~GLOBAL_CORES_MASK | self.cores << GLOBAL_CORES_SHIFT
        if self.model:
            model_err = self.model.write(addr, data, strb, dut_pslverr=err, **observed)
            if err is not None and model_err != err:
                raise AssertionError(f"write {addr:03x}: PSLVERR {err} expected, model {model_err}")
            err = model_err
        if err is None:
            raise ValueError(f"write {addr:03x} needs an expected PSLVERR")
        self.op(f"write {addr:03x} {data & 0xFFFFFFFF:08x} {strb:x} {int(err)}")

    def read(self, addr, data=None, mask=0xFFFFFFFF, err=None, progress=False):
        """APB read; expected data and PSLVERR from the model unless given. Set progress for
        a value that depends on how far the design has got, which the model cannot predict.
        """
        if self.model and not progress:
            model_data, model_err, model_mask = self.model.read(addr)
            if data is not None and (data ^ model_data) & mask & model_mask:
                raise AssertionError(f"read {addr:03x}: {data:08x} expected, model {model_data:08x}")
            if err is not None and err != model_err:
                raise AssertionError(f"read {addr:03x}: PSLVERR {err} expected, model {model_err}")
            data = model_data if data is None else data
            err = model_err if err is None else err
            mask &= model_mask
        if progress and err is None:
            err = 0
        if data is None or err is None:
            raise ValueError(f"read {addr:03x} needs an expected value")

        # Refuse a read that compares no bit, which would pass whatever the design returns
        if not err and not mask & 0xFFFFFFFF:
            raise ValueError(f"read {addr:03x} checks no bit: the model cannot predict it "
                             "here, so give the value with progress=True")
        self.op(f"read {addr:03x} {data & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x} {int(err)}")

    def poll(self, addr, data, mask=0xFFFFFFFF, cycles=100000):
        self.op(f"poll {addr:03x} {data:08x} {mask:08x} {cycles}")

    def wait(self, cycles):
        self.op(f"wait {cycles}")

    def mark(self):
        """Take the cycle in which the last APB transfer completed as the reference of at()."""
        self.op("mark")

    def at(self, cycles):
        """Place the next APB transfer so that it completes cycles after the mark. The poller
        must be off, so that no other transfer holds the bus."""
        if cycles < 2:
            raise ValueError("a transfer completes at least two cycles after the previous one")
        self.op(f"at {cycles}")

    def observe(self, key, addr, values, mask=0xFFFFFFFF):
        """APB read whose masked data must be one of values; the testbench keeps it as
        observation key, which can decide the expected records (flush_at_pop)."""
        if not 0 < len(values) <= 4:
            raise ValueError("an observation allows one to four values")
        values = list(values) + [values[-1]] * (4 - len(values))
        self.op(f"observe {key} {addr:03x} {mask:08x} " + " ".join(f"{v:08x}" for v in values))

    def count(self, key, addr, low, high, mask=0xFFFFFFFF, base=None):
        """APB read whose masked data, less observation base where one is given, must lie from
        low to high; the testbench keeps that count as observation key for a condition on a
        range of observations (abort_counted)."""
        self.op(f"count {key} {addr:03x} {mask:08x} {low} {high} {-1 if base is None else base}")

    def side_seen(self, labels, count=1):
        """The records checked so far matched an entry named by one of labels (see expect_any) at
        least count times. Put it after a sync that covers those records."""
        self.op(f"sideseen {count} " + " ".join(labels))

    def sync(self):
        """Wait until the outputs of everything pushed so far have been seen."""
        self.queued = 0
        if self.model:
            self.model.drain()
            self.model.block.written()
            self.collect()
        records = sum(len(s.records) for s in self.segments)
        decisions = sum(len(s.decisions) for s in self.segments)
        releases = sum(len(s.releases) for s in self.segments)
        self.op(f"sync {records} {decisions} {releases}")

    def settle(self):
        """Wait until the block has taken every queued entry. Nothing may stall it with
        entries still queued."""
        self.poll(QUEUE_STATUS, 0, 0xF)
        self.queued = 0

    def wait_room(self):
        """Wait until the queue has a free entry, for a push behind commands that the block
        takes only as its stages free up. The depth must be a power of two."""
        if self.queue_depth & (self.queue_depth - 1):
            raise ValueError(f"queue depth {self.queue_depth} is not a power of two")
        self.poll(QUEUE_STATUS, 0, self.queue_depth)

    def room(self):
        """Settle before an entry that could find the queue full, counting every entry queued
        since the last sync or settle."""
        if self.queued >= self.queue_depth:
            self.settle()

    def drain(self):
        """Let the model finish everything pushed so far, without waiting in the testbench."""
        if self.model:
            self.model.drain()
            self.collect()

    def ring(self, enable):
        if self.model:
            self.model.reading = bool(enable)
        self.op(f"ring {int(enable)}")

    def poller(self, enable):
        self.op(f"poller {int(enable)}")

    def axi(self, aw_stall=0, w_stall=0, b_stall=0, b_gather=1):
        self.op(f"axi {aw_stall} {w_stall} {b_stall} {b_gather}")

    def axi_error(self, offset, resp=AXI_SLVERR):
        """Answer the burst offset places after the last one accepted so far with resp."""
        if self.model:
            self.model.block.axi_error_injected()
        self.op(f"axierr {offset} {resp}")

    def axi_halted(self, index, cycles=100000):
        """Wait until the writer has halted on the slot with pointer value index; the model
        predicts AXI_ERROR from then on."""
        self.poll(AXI_ERROR, 1 | (index & 0xFFFF) << 16, cycles=cycles)
        if self.model:
            self.model.block.axi_error_seen(index)

    def ring_pause(self, cycles):
        """Software stops reading the ring for cycles, then reads on by itself."""
        self.op(f"ringpause {cycles}")

    def power(self, mode, ready_percent=50):
        self.op(f"pwr {mode} {ready_percent}")

    def irq(self, level=None):
        """Check irq_o; the level comes from the model unless given."""
        if level is None:
            level = self.model.irq()
        self.op(f"irq {int(level)}")

    def abort_work(self, busy):
        """The decoder had work (busy) or none in the cycle in which the last abort was written,
        by the rule of the decoder clock without the abort itself. Needs the RTL, not a netlist."""
        self.op(f"abortwork {int(busy)}")

    def wait_llr(self, reads):
        self.op(f"waitllr {reads}")

    def wait_records(self, count):
        self.op(f"waitrec {count}")

    def scan(self, enable):
        """Drive test_enable_i from the next falling edge on. The model has no decoder clock,
        so its outputs do not depend on it."""
        self.op(f"scan {int(enable)}")

    def watchdog(self, cycles):
        self.op(f"watchdog {cycles}")

    def reset(self, cycles=4, prefix=False):
        """Reset pulse; the outputs expected so far may be cut short when prefix is set."""
        self._new_segment(prefix)
        self.op(f"reset {cycles}")

    def reset_setup(self, cycles, edges, prefix=False):
        """Reset pulse of cycles cycles with the next APB access started after edges rising
        edges in reset, so that its setup phase falls in the reset (edges up to cycles + 1,
        the last cycle of the internal reset). The poller is off afterwards, and prefix is as
        for reset()."""
        if not 0 <= edges <= cycles + 1:
            raise ValueError(f"an access after {edges} edges does not start in the reset")
        self._new_segment(prefix)
        self.op(f"resetsetup {cycles} {edges}")

    def _new_segment(self, prefix):
        # Close the expected outputs before a reset and reset the model with the block
        if self.model:
            self.model.drain()
            self.collect()
            self.model.reset()
        self.segments[-1].prefix = prefix
        self.segments.append(Segment())
        self.queued = 0

    def first_access(self):
        """The first cycle after the last reset must have held an APB setup phase."""
        self.op("firstaccess")

    # Configuration
    def configure(self, cfg, commit=True, previous=None):
        """Write every shadow register that differs from previous, then commit."""
        old = previous.to_registers() if previous else {}
        for addr, value in sorted(cfg.to_registers().items()):
            if previous is None or old.get(addr) != value:
                self.write(addr, value, err=0)
        if commit:
            self.commit()

    def commit(self, err=0):
        self.write(CTRL, CTRL_COMMIT, err=err)
        if not err:
            self.queued += 1

    def flush(self, in_queue):
        """CTRL.FLUSH while in_queue commands wait in the queue."""
        self.write(CTRL, CTRL_FLUSH, err=0, flush_in_queue=in_queue)

    def abort_any(self, tag, missed=True):
        """CTRL.ABORT of tag at a moment that is not pinned down: its summary may show any
        number of decodes done before the abort, or, with missed, none at all when the abort
        came too late. Each number is taken before and after the place of the first wake-up
        try of the command, where WINDOW is given. The other records of the command must not
        depend on the abort point. Only the oldest command with the tag gets alternatives, so
        a younger one that shares it must come out the same whatever the abort point."""
        outcomes = []
        block = self.model.block
        for completed in ([None] if missed else []) + list(range(65)):
            runs = []
            for window in (None,) if completed is None else (False, True):
                # Share the records and trials made so far, which no later step changes
                memo = {id(block.records): list(block.records),
                        id(block.trials): list(block.trials)}
                trial = copy.deepcopy(self.model, memo)
                trial.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, dut_pslverr=0,
                            abort_completed=completed, abort_window=window)
                trial.drain()

                # Skip a point that the model rules out
                if len(trial.block.mismatches) > len(block.mismatches):
                    continue
                records = []
                for r in trial.block.records[trial.taken[0]:]:
                    if r.tag == tag:
                        records.append(r.words)
                        if r.kind == "SUMMARY":
                            break
                if records not in runs:
                    runs.append(records)
            if len(outcomes) > int(missed) and runs == outcomes[-1]:
                break
            outcomes.append(runs)
        if missed:
            outcomes = outcomes[1:] + outcomes[:1]
        outcomes = [records for runs in outcomes for records in runs]
        others = {tuple(map(tuple, records[:-1])) for records in outcomes}
        if len(others) != 1:
            raise AssertionError(f"abort of {tag:#x}: DCI records depend on the abort point")
        summaries = []
        for records in outcomes:
            if records[-1] not in summaries:
                summaries.append(records[-1])
        self.alternatives[tag] = [(summary, None, None) for summary in summaries[1:]]
        self.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, err=0, abort_completed=0,
                   abort_window=False)

    def trials_base(self, key):
        """CNT_TRIALS, read at a sync as observation 3 key, from which abort_counted() with the
        same key counts. The count is read because an earlier abort leaves it open."""
        self.trial_bases[key] = self.model.block.counters[CNT_TRIALS]
        self.count(3 * key, CNT_TRIALS, 0, 0xFFFFFFFF)

    def poll_trials(self, key, at_least, cycles=100000):
        """Wait until CNT_TRIALS, counted from trials_base(key), reaches at_least."""
        self.op(f"pollcount {CNT_TRIALS:03x} ffffffff {at_least} {cycles} {3 * key}")

    def read_trials(self, key):
        """CNT_TRIALS, counted from trials_base(key), must equal the decodes of the model since
        that read. Put it after a sync."""
        count = self.model.block.counters[CNT_TRIALS] - self.trial_bases[key]
        self.count(3 * key + 1, CNT_TRIALS, count, count, base=3 * key)

    def abort_counted(self, tag, key, built=True, before=2, after=4, least=0):
        """CTRL.ABORT of tag between two reads of CNT_TRIALS, before cycles ahead of it and
        after cycles behind it, each counted from trials_base(key) and kept as observations
        3 key + 1 and 3 key + 2. The summary of tag may show k of its decodes returned where
        the count of the decodes ahead of tag plus k lies between the two reads, the fewest
        also where that sum lies above the second read (the abort landed before the decodes
        ahead of tag had all returned), and the abort may show as missed once all of them may have returned, or, unless the case
        knows that the list of tag is built (built), while none may have. A case that knows
        that least decodes of tag have returned allows no fewer. The other records must not
        depend on k. Needs the poller off and a command without wake-up candidates, and every
        command pushed since the base read still undrained."""
        block = self.model.block
        trials = 0

        # Outcomes of the model at each count of returned decodes, and with the abort missed
        runs = {}
        for completed in [None] + list(range(least, 65)):
            memo = {id(block.records): list(block.records), id(block.trials): list(block.trials),
                    id(block.decisions): list(block.decisions),
                    id(block.releases): list(block.releases)}
            trial = copy.deepcopy(self.model, memo)
            trial.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, dut_pslverr=0,
                        abort_completed=completed, abort_window=False)
            trial.drain()
            if len(trial.block.mismatches) > len(block.mismatches):
                continue
            records, tags, _, _ = trial.take()
            runs[completed] = [(t, w) for t, w in zip(tags, records)]
            if completed is None:
                issued = [t.tag for t in trial.block.trials[len(block.trials):]]
                earlier = trials + issued.index(tag) if tag in issued else None
                decodes = issued.count(tag)
            elif completed >= decodes:
                break
        if earlier is None:
            raise ValueError(f"abort of {tag:#x}: the command has no decode")
        def summary(completed):
            return [w for t, w in runs[completed] if t == tag][-1]

        others = {tuple((t, tuple(w)) for t, w in run if w is not summary(completed))
                  for completed, run in runs.items()}
        if len(others) != 1:
            raise AssertionError(f"abort of {tag:#x}: records other than its summary depend on "
                                 "the abort point")

        # The model takes the branch of the fewest returned decodes, whose summary comes first
        base, low, high = 3 * key, 3 * key + 1, 3 * key + 2
        conditions = [(summary(least), low, NO_HIGH_KEY, earlier + least)]
        for completed in range(least + 1, decodes + 1):
            conditions.append((summary(completed), low, high, earlier + completed))
        conditions.append((summary(None), high, high, earlier + decodes))
        if not built and not least:
            conditions.append((summary(None), low, low, earlier))
        if tag in self.alternatives:
            raise ValueError(f"tag {tag:#x} already has alternative records")
        self.conditions[tag] = conditions[0][1:]
        self.alternatives[tag] = conditions[1:]

        self.count(low, CNT_TRIALS, trials, earlier + decodes, base=base)
        self.mark()
        self.at(before)
        self.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, err=0, abort_completed=least,
                   abort_window=False)
        self.at(before + after)
        self.count(high, CNT_TRIALS, trials, earlier + decodes, base=base)

    def flush_at_pop(self, in_queue, cycle, key):
        """CTRL.FLUSH placed cycle cycles after the mark while in_queue commands wait in a
        queue without commit markers, the oldest of which may leave the queue around then.
        QUEUE_STATUS is read two cycles before the flush as observation 2 key and two cycles
        after it as observation 2 key + 1. The oldest command must be flushed when it was still
        queued after the flush (level in_queue after), and taken as usual when it had left
        before the flush (level in_queue - 1 before); in between both outcomes are allowed.
        The other commands must be flushed either way."""
        block = self.model.block
        if any(entry.marker for entry in block.queue):
            raise ValueError("flush_at_pop needs a queue without commit markers")
        commands = [entry.command for entry in block.queue]
        if not 0 < in_queue <= len(commands):
            raise ValueError(f"{in_queue} commands in the queue, the model holds {len(commands)}")
        head = commands[len(commands) - in_queue].tag

        # Run the model both ways
        outcomes = []
        for flushed in (in_queue, in_queue - 1):
            memo = {id(block.records): list(block.records), id(block.trials): list(block.trials),
                    id(block.decisions): list(block.decisions),
                    id(block.releases): list(block.releases)}
            trial = copy.deepcopy(self.model, memo)
            trial.write(CTRL, CTRL_FLUSH, dut_pslverr=0, flush_in_queue=flushed)
            trial.drain()
            records, tags, decisions, releases = trial.take()
            outcomes.append(([(t, w) for t, w in zip(tags, records)], decisions, releases))

        # Only the summary of the oldest command may differ
        (flushed_records, decisions, releases), (left_records, left_decisions, left_releases) = \
            outcomes
        head_flushed = [w for t, w in flushed_records if t == head]
        head_left = [w for t, w in left_records if t == head]
        if len(head_flushed) != 1 or len(head_left) != 1:
            raise AssertionError(f"flush at the pop of {head:#x}: its command must make no DCI "
                                 f"record ({len(head_left) - 1} when it is not flushed)")
        others = [[(t, w) for t, w in records if t != head] for records in
                  (flushed_records, left_records)]
        if others[0] != others[1] or decisions != left_decisions or releases != left_releases:
            raise AssertionError(f"flush at the pop of {head:#x}: the other outputs depend on "
                                 "whether it was flushed")
        if head in self.alternatives:
            raise ValueError(f"tag {head:#x} already has alternative records")
        self.conditions[head] = (2 * key, in_queue)
        self.alternatives[head] = [(head_left[0], 2 * key + 1, in_queue - 1)]

        self.at(cycle - 2)
        self.observe(2 * key, QUEUE_STATUS, [in_queue, in_queue - 1], mask=0xF)
        self.at(cycle)
        self.write(CTRL, CTRL_FLUSH, err=0, flush_in_queue=in_queue)
        self.at(cycle + 2)
        self.observe(2 * key + 1, QUEUE_STATUS, [in_queue, in_queue - 1], mask=0xF)

    def branches(self, tag, points):
        """Outputs of the model, as take() gives them, for an abort of tag at each
        (completed, window) point, without changing the model."""
        block = self.model.block
        outcomes = []
        for completed, window in points:
            memo = {id(block.records): list(block.records), id(block.trials): list(block.trials),
                    id(block.decisions): list(block.decisions),
                    id(block.releases): list(block.releases)}
            trial = copy.deepcopy(self.model, memo)
            trial.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, dut_pslverr=0,
                        abort_completed=completed, abort_window=window)
            trial.drain()
            outcomes.append(trial.take())
        return outcomes

    def expect_any(self, tag, alternatives, labels):
        """Let the next summary of tag be any of alternatives (summary words) instead of the
        model's. labels name the model's summary and then each alternative, and the testbench
        counts the records that it sees under each name (side_seen)."""
        if tag in self.alternatives:
            raise ValueError(f"tag {tag:#x} already has alternative records")
        if len(labels) != 1 + len(alternatives):
            raise ValueError(f"{len(labels)} names for {len(alternatives)} alternatives")
        self.alternatives[tag] = [(words, None, None) for words in alternatives]
        self.sides[tag] = list(labels)

    def expect_observed(self, tag, condition, alternatives, labels):
        """As expect_any, with each summary allowed only where an observation read a value:
        condition is the (key, value) of the model's summary, alternatives are (summary words,
        key, value), and one summary can be listed under several conditions. A condition
        (key, key_high, value) instead allows the summary where value lies from observation key
        to observation key_high."""
        if tag in self.alternatives:
            raise ValueError(f"tag {tag:#x} already has alternative records")
        if len(labels) != 1 + len(alternatives):
            raise ValueError(f"{len(labels)} names for {len(alternatives)} alternatives")
        self.conditions[tag] = condition
        self.alternatives[tag] = list(alternatives)
        self.sides[tag] = list(labels)

    def abort(self, tag, completed, window=None):
        """CTRL.ABORT of tag after completed decodes of it have returned (None: no effect).
        Set window when the abort comes after the place of the first wake-up try of the
        command, which completed alone cannot always tell."""
        self.write(CTRL, CTRL_ABORT | (tag & 0xFF) << 8, err=0, abort_completed=completed,
                   abort_window=window)

    def control(self, bits, tag=0, in_queue=None, completed=None, window=None):
        """One CTRL write with any of its command bits; PSLVERR comes from the model. The flush
        meets in_queue queued commands and the abort of tag lands after completed of its
        decodes have returned, and after the place of its first wake-up try with window."""
        self.write(CTRL, bits | (tag & 0xFF) << 8, flush_in_queue=in_queue,
                   abort_completed=completed, abort_window=window)

    def commit_refusals(self, base, failing):
        """Commit a changed copy of the committed base for each (name, change, code, index)
        of failing, after checking the model's code and index against the specification's.
        Each commit must be refused with its CFG_ERROR and interrupt, and base is written
        back after it."""
        for name, change, code, index in failing:
            self.say(f"code {code} index {index}: {name}")
            bad = base.copy()
            change(bad)
            if check_config(bad) != (code, index):
                raise AssertionError(f"{name}: model {check_config(bad)}, specification "
                                     f"{(code, index)}")
            self.configure(bad, commit=False, previous=base)
            self.commit(err=0)
            self.read(CFG_ERROR)
            self.read(STATUS, mask=0xFF03)
            self.read(INT_STATUS, INT_CFG_ERROR, mask=INT_CFG_ERROR)
            self.irq()
            self.write(INT_STATUS, INT_CFG_ERROR, err=0)
            self.configure(base, commit=False, previous=bad)

    def wait_commit(self):
        self.drain()
        self.poll(STATUS, 0, 1)

    # Occasions
    def push(self, cmd, image=None, err=None, share=1):
        """Load the occasion's LLR image when its region is free, then push the command. With
        share, the image serves this push and the next share - 1 pushes without an image,
        and its region stays in use until the release of the last of them."""
        if image is not None:
            self.op(f"load {image} {share}")
            if self.model:
                self.model.load(*self.images[image])
        cmd0, cmd1 = cmd.to_registers()
        self.write(CMD0, cmd0, err=0)
        self.write(CMD1, cmd1, err=0)
        self.write(CMD_PUSH, 1, err=0 if err is None else err)
        if not err:
            self.queued += 1

    def fill(self, cmd, level, limit):
        """Push copies of cmd until QUEUE_STATUS.LEVEL reaches level, or until a push is
        refused when level is above the queue depth; at most limit pushes. The queue must be
        empty and the pipeline stalled, so the last pushes (level, or the depth) stay in the
        queue.

        The model takes limit pushes; the testbench drops the expected outputs of the
        pushes it did not make. The tag of cmd must be unique in the segment.
        """
        group = self.fill_groups
        self.fill_groups += 1
        tail = min(level, self.queue_depth)
        if self.model:
            cmd0, cmd1 = cmd.to_registers()
            self.model.write(CMD0, cmd0)
            self.model.write(CMD1, cmd1)
            for _ in range(limit):
                self.model.write(CMD_PUSH, 1, dut_pslverr=False)
        cmd0, cmd1 = cmd.to_registers()
        if self.model and level > self.queue_depth:
            self.model.block.int_status |= INT_QUEUE_OVERFLOW
        self.op(f"fill {group} {level} {limit} {tail} {cmd0:08x} {cmd1:08x}")
        self.queued = tail
        self.fills.append((group, cmd.tag, limit))

    def image(self, cfg, cmd, sends=(), sigma=NOISE_SIGMA, scale=LLR_SCALE, soft=()):
        """LLR buffer image of one occasion: noise over the CORESET rows, for each send
        (raw candidate index, payload bits, RNTI value) its encoded, scrambled soft bits, and
        for each entry of soft (candidate, soft bits) those soft bits as given.
        """
        cs = cfg.coresets[cmd.coreset]
        beats = cs.duration * cs.row_stride
        buffer = fetch.new_buffer()
        noise = np.rint(self.rng.normal(0.0, sigma, (beats, 16)) * scale)
        rows = np.arange(cmd.llr_base, cmd.llr_base + beats) % fetch.BUFFER_BEATS
        buffer[rows] = np.clip(noise, -128, 127).astype(np.int8)
        occasion = candidates.generate(cfg, cmd)
        used = set()
        for raw_idx, _, _ in sends:
            span = cce_span(occasion, raw_idx)
            if span & used:
                raise ValueError(f"candidate {raw_idx} overlaps another transmission")
            used |= span
        for raw_idx, payload, rnti in sends:
            cand = occasion.candidates[raw_idx]
            assert cand.kind == candidates.NORMAL, f"candidate {raw_idx} is {cand.kind}"
            A = cfg.size_classes[cand.size_class].payload_size
            E = candidates.E_PER_CCE << cand.al_log2
            K, N, _ = polar.code_params(A, E)
            bits = polar.encode(polar.crc_attach(payload, rnti), K, N, E)
            c_init = occasion.c_init_ue if cand.ue_scrambling else occasion.c_init_common
            symbols = 1.0 - 2.0 * scramble.scramble_bits(bits, c_init)
            received = symbols + self.rng.normal(0.0, sigma, E)
            llrs = np.clip(np.rint(received * scale), -128, 127).astype(np.int8)
            fetch.write_candidate(buffer, cfg, cmd, cand.first_cce, cand.al_log2, llrs)
        for cand, llrs in soft:
            fetch.write_candidate(buffer, cfg, cmd, cand.first_cce, cand.al_log2, llrs)
        index = len(self.images)
        self.images[index] = (cmd.llr_base, buffer[rows])
        return index

    def payload(self, size):
        return self.rng.integers(0, 2, size)

    def send(self, cfg, cmd, rnti, **where):
        """(raw index, random payload, RNTI value) for the one decode that matches where."""
        occasion = candidates.generate(cfg, cmd)
        found = find(occasion, **where)
        size = cfg.size_classes[occasion.candidates[found].size_class].payload_size
        return found, self.payload(size), rnti

    def pick(self, cfg, cmd, wanted, strict=True):
        """Sends for (RNTI, where) pairs, each on the first matching decode whose CCEs are
        free of the ones picked before it; without strict, a pair with no free decode is
        left out."""
        occasion = candidates.generate(cfg, cmd)
        used = set()
        sends = []
        for rnti, where in wanted:
            for raw_idx in matching(occasion, **where):
                span = cce_span(occasion, raw_idx)
                if not span & used:
                    break
            else:
                if not strict:
                    print(f"occasion {cmd.tag:#x}: no free candidate for {where}, left out")
                    continue
                raise ValueError(f"no free candidate for {where} in occasion {cmd.tag:#x}")
            used |= span
            size = cfg.size_classes[occasion.candidates[raw_idx].size_class].payload_size
            sends.append((raw_idx, self.payload(size), rnti))
        return sends

    def start(self, ring_base=0x10000, ring_size=6, int_enable=0x7F):
        """Ring, interrupts and background software for a traffic case."""
        self.write(RING_BASE, ring_base, err=0)
        self.write(RING_SIZE, ring_size, err=0)
        self.write(INT_ENABLE, int_enable, err=0)
        self.ring(True)
        self.poller(True)

    def start_committed(self, cfg, watchdog=600000, ready_percent=None):
        """Watchdog, ring and committed cfg, with power mode 0 when ready_percent is set."""
        self.watchdog(watchdog)
        self.start(ring_size=6)
        if ready_percent is not None:
            self.power(0, ready_percent)
        self.configure(cfg)
        self.wait_commit()

    # Measurements
    def throughput(self, records, target, figure=None):
        self.throughput_start()
        self.throughput_stop(records, target, figure)

    def throughput_start(self):
        """Start the throughput clock once the last APB transfer has completed."""
        self.op("tstart")

    def throughput_stop(self, records, target, figure=None):
        """Wait for records OKAY write responses since the start and check the cycles to the
        last of them against target, or only print them when target is 0. The cycles are
        kept as figure, a small number, for throughput_ratio()."""
        self.op(f"tstop {records} {target}")
        if figure is not None:
            self.op(f"tkeep {figure}")

    def throughput_ratio(self, reference, figure, percent):
        """Kept figure must be at most percent of kept figure reference."""
        self.op(f"tratio {reference} {figure} {percent}")

    def decode_cycles(self, target):
        """No decode since the last such step took more than target cycles in its core, from
        the hand-over of its context to its outcome. A target of 0 only restarts the count.
        Needs the RTL, not a netlist."""
        self.op(f"deccycles {target}")

    def core_contexts(self, core, low, high):
        """Core was handed low to high contexts since its last such step. Needs the RTL, not a
        netlist."""
        if not 0 <= low <= high:
            raise ValueError(f"no count lies from {low} to {high}")
        self.op(f"corecontexts {core} {low} {high}")

    def abort_end(self, core, cycles):
        """Core had a decode running when the last abort took effect, and it ended (the busy
        flag fell or the outcome came) at most cycles later. Needs the RTL, not a netlist."""
        self.op(f"abortend {core} {cycles}")

    def front_gap(self):
        """The next context filled starts a new stretch of the front, after an idle gap."""
        self.op("frontgap")

    def front_cycles(self, target, trials):
        """Since the last such step, the front filled at least trials contexts, and each
        filled a context at most target cycles after the previous one whenever a context was
        free all that time. With both 0, the step only restarts the count. Needs the RTL,
        not a netlist."""
        self.op(f"frontcycles {target} {trials}")

    def wake_statistics_reset(self):
        self.op("statreset")

    def wake_mean(self, target):
        self.op(f"wakemean {int(round(target * 1000))}")

    def check_outputs(self, records, releases):
        """Cross-check the model's outputs of this segment against ones written by hand."""
        segment = self.segments[-1]
        model_records = [entry[0] for entry in segment.records]
        model_releases = [tag for tag, _, _ in segment.releases]
        if model_records != [list(r) for r in records] or model_releases != list(releases):
            raise AssertionError(f"model outputs {model_records} {model_releases} differ from "
                                 f"the specification's {records} {releases}")

    # Expected outputs written by hand from the interface specification
    def expect_record(self, words, group=None, index=0):
        self.segments[-1].records.append((words, group, index, [], None))

    def expect_release(self, tag, group=None, index=0):
        self.segments[-1].releases.append((tag, group, index))

    def expect_decision(self, wake, dormancy, dormancy_valid, window_tag, from_hit):
        self.segments[-1].decisions.append((wake, dormancy, dormancy_valid, window_tag, from_hit))

    def collect(self):
        """Move the model's new outputs into the current segment."""
        first = self.model.taken[0]
        records, tags, decisions, releases = self.model.take()
        segment = self.segments[-1]
        epoch_cores = [r.cores for r in self.model.block.records[first:first + len(records)]]
        seen = {}
        fill_of = {tag: (group, limit) for group, tag, limit in self.fills}
        for words, tag, cores in zip(records, tags, epoch_cores):
            if words[0] & 0xFF == 2:
                segment.cores[len(segment.records)] = cores
            if tag in fill_of and words[0] & 0xFF == 2:
                group, _ = fill_of[tag]
                index = seen.get(("rec", tag), 0)
                seen[("rec", tag)] = index + 1
                segment.records.append((words, group, index, [], None))
            elif tag in self.alternatives and words[0] & 0xFF == 2:
                segment.records.append((words, None, 0, self.alternatives.pop(tag),
                                        self.conditions.pop(tag, None)))
                if tag in self.sides:
                    position = (len(self.segments) - 1, len(segment.records) - 1)
                    self.record_sides[position] = self.sides.pop(tag)
            else:
                segment.records.append((words, None, 0, [], None))
        for tag in releases:
            if tag in fill_of:
                group, _ = fill_of[tag]
                index = seen.get(("rel", tag), 0)
                seen[("rel", tag)] = index + 1
                segment.releases.append((tag, group, index))
            else:
                segment.releases.append((tag, None, 0))
        segment.decisions.extend(decisions)
        self.fills = [f for f in self.fills if f[0] not in {g for g, _ in fill_of.values()}]

    # Files
    def finish(self, out):
        if self.model:
            self.model.drain()
            self.collect()
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "program.txt"), "w") as f:
            f.write(f"# {self.name}\n")
            for line in self.lines:
                f.write(line + "\n")
            f.write("end\n")
        with open(os.path.join(out, "images.txt"), "w") as f:
            for index, (base, rows) in self.images.items():
                f.write(f"image {index} {base} {len(rows)}\n")
                for offset, row in enumerate(rows):
                    value = int.from_bytes(row.astype(np.int8).tobytes(), "little")
                    f.write(f"{(base + offset) % fetch.BUFFER_BEATS} {value:032x}\n")
        with open(os.path.join(out, "records.txt"), "w") as f:
            for number, segment in enumerate(self.segments):
                f.write("seg prefix\n" if segment.prefix else "seg full\n")
                for position, entry in enumerate(segment.records):
                    words, group, index, alternatives, condition = entry
                    text = " ".join(f"{w & (2**64 - 1):016x}" for w in words)
                    if condition is not None and len(condition) == 3:
                        f.write(f"recin {condition[0]} {condition[1]} {condition[2]:08x} "
                                f"{text}\n")
                    elif condition is not None:
                        f.write(f"recif {condition[0]} {condition[1]:08x} {text}\n")
                    elif group is None:
                        f.write(f"rec {text}\n")
                    else:
                        f.write(f"orec {group} {index} {text}\n")
                    for other, *condition in alternatives:
                        text = " ".join(f"{w & (2**64 - 1):016x}" for w in other)
                        if condition[0] is None:
                            f.write(f"alt {text}\n")
                        elif len(condition) == 3:
                            f.write(f"altin {condition[0]} {condition[1]} {condition[2]:08x} "
                                    f"{text}\n")
                        else:
                            f.write(f"altif {condition[0]} {condition[1]:08x} {text}\n")
                    labels = self.record_sides.get((number, position))
                    if labels is not None:
                        if len(labels) != 1 + len(alternatives):
                            raise ValueError(f"{len(labels)} sides for a record with "
                                             f"{len(alternatives)} alternatives")
                        f.write("side " + " ".join(labels) + "\n")
        with open(os.path.join(out, "decisions.txt"), "w") as f:
            for segment in self.segments:
                f.write("seg\n")
                for wake, dormancy, valid, window_tag, from_hit in segment.decisions:
                    f.write(f"dec {int(wake)} {dormancy:02x} {int(valid)} {window_tag:02x} "
                            f"{int(from_hit)}\n")
        with open(os.path.join(out, "releases.txt"), "w") as f:
            for segment in self.segments:
                f.write("seg\n")
                for tag, group, index in segment.releases:
                    if group is None:
                        f.write(f"rel {tag:02x}\n")
                    else:
                        f.write(f"orel {group} {index} {tag:02x}\n")
        with open(os.path.join(out, "trials.txt"), "w") as f:
            for segment in self.segments:
                f.write("seg\n")
                for tag, cores, low, high in self.trial_bounds(segment):
                    f.write(f"cmd {tag:02x} {cores} {low} {high}\n")
        counts = [(len(s.records), len(s.decisions), len(s.releases)) for s in self.segments]
        print(f"{self.name}: {len(self.lines)} operations, {len(self.images)} images, "
              f"expected (records, decisions, releases) per segment {counts}")

    def trial_bounds(self, segment):
        """Per summary of the segment, in command order: its tag, GLOBAL.CORES of its epoch and
        the fewest and most trials it can hand to the cores. A decode that ended as HIT,
        CRC_FAIL or EARLY_STOP was handed over, and one removed by an abort or a wake-up
        candidate left untried may have been."""
        bounds = []
        for position, (words, _, _, alternatives, _) in enumerate(segment.records):
            if words[0] & 0xFF != 2:
                continue
            cores = segment.cores.get(position, self.cores)
            if cores is None:
                raise ValueError(f"summary {words[0]:#x} has no core count")
            low, high = None, 0
            for summary in [words] + [other for other, *_ in alternatives]:
                raw = summary[0] >> 40 & 0x7F
                codes = [summary[2 + i // 16] >> (4 * (i % 16)) & 0xF for i in range(raw)]
                done = sum(1 for code in codes if code in (1, 2, 3))
                maybe = sum(1 for code in codes if code in (6, 7, 8, 9))
                low = done if low is None else min(low, done)
                high = max(high, done + maybe)
            bounds.append((words[0] >> 8 & 0xFF, cores, low, high))
        return bounds


class CommandErrors:
    """Command errors (CORESET 0 is disabled after reset), one summary each."""

    def __init__(self, sc):
        self.sc = sc
        self.tag = 0

    def push(self, count):
        for _ in range(count):
            self.sc.push(Command(tag=self.tag, slot=self.tag % 10))
            self.tag = (self.tag + 1) & 0xFF
        self.sc.drain()

    def written(self):
        return self.sc.model.block.ring_records
