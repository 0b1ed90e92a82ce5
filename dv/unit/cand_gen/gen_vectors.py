#!/usr/bin/env python3
"""Write candidate generator vectors from the reference model.

The vector file is read by tb_cand_gen.sv. Every line is a keyword and
decimal fields:

  cfg numerology list_size cell_id c_rnti wake_enable budget default_wake cores
  cell c configured n_ci
  cs p enable groups duration interleaved bundle size shift id_valid id
  ss s enable coreset common wake_up class_mask rnti_mask n0 n1 n2 n3 n4
  sscell s c configured class_mask n0 n1 n2 n3 n4
  class c payload rnti_mask wake_position dormancy o0 w0 o1 w1 o2 w2 o3 w3
        cif_valid cif_position
  rnti r enable ps_rnti value
  ready cand_percent occ_percent queue_gap
  marker wake_changed
  reset delay
  cmd flushed tag slot coreset mask cell_mask llr_base wake_occ last window measure
  info status error raw distinct hist_clear epoch c_init_common c_init_ue
       list_log2 row_stride num_cces
  cand raw kind dup_of ss ss_mask al_log2 m class first_cce rnti_mask ue wake
       cell cell_mask
  end

cfg to rnti lines edit the shadow configuration, a marker commits it, and
every cmd line is followed by its info line and its candidate lines. A
reset line resets the block delay cycles after the entry before it left the
queue, and the command then in the block is discarded.

The hashing vector file is read by tb_cand_gen_arith.sv, one line per
CORESET, slot, C-RNTI, CCE count and set of n_CI values:

  hash coreset slot c_rnti num_cces n_ci1 n_ci2 n_ci3 y offset_0_0 ... offset_3_4

offset_c_j is (Y + n_CI of entry c) mod floor(num_cces / 2^j), or -1 where
that is zero, for entry c from 0 (n_CI 0) to 3 and level j from 0 to 4.
"""

import argparse
import random
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from plw_model import candidates as model  # noqa: E402
from plw_model.config import (  # noqa: E402
    CellCfg, ClassCfg, Command, Config, CoresetCfg, RntiCfg, SearchSpaceCfg, SsCellCfg, WakeCfg)

STATUS_CODES = {model.STATUS_OK: 0, model.STATUS_CMD_ERROR: 1, "FLUSHED": 2}
KIND_CODES = {model.NORMAL: 0, model.DUPLICATE: 1, model.INFEASIBLE: 2}
LIST_LOG2 = {1: 0, 2: 1, 4: 2, 8: 3}
LEVELS = (1, 2, 4, 8, 16)
NUM_CLASSES = 16
NUM_CELLS = 4


class Writer:
    """Keeps the shadow and active configuration and the expected results."""

    def __init__(self):
        self.lines = []
        self.shadow = Config()
        self.active = Config()
        self.epoch = 0
        self.hist_pending = False
        self.tag = 0
        self.cover = Counter()
        self.commands = 0

    def emit(self, *fields):
        self.lines.append(" ".join(str(int(f)) if not isinstance(f, str) else f for f in fields))

    def ready(self, cand_percent, occ_percent, queue_gap):
        self.emit("ready", cand_percent, occ_percent, queue_gap)

    def commit(self, cfg, wake_changed=False):
        self.shadow = cfg.copy()
        c = self.shadow
        self.emit("cfg", c.numerology, c.list_size, c.cell_id, c.c_rnti, c.wake.enable, c.wake.budget,
                  c.wake.default_wake, c.cores)
        for k in range(1, NUM_CELLS):
            self.emit("cell", k, c.cells[k].configured, c.cells[k].n_ci)
        for p, cs in enumerate(c.coresets):
            self.emit("cs", p, cs.enable, cs.num_groups, cs.duration, cs.interleaved, cs.bundle_size,
                      cs.interleaver_size, cs.shift_index, cs.scrambling_id_valid, cs.scrambling_id)
        for s, ss in enumerate(c.search_spaces):
            self.emit("ss", s, ss.enable, ss.coreset, ss.common, ss.wake_up, ss.class_mask, ss.rnti_mask,
                      *ss.num_candidates)
            for k in range(1, NUM_CELLS):
                entry = ss.cells[k]
                self.emit("sscell", s, k, entry.configured, entry.class_mask, *entry.num_candidates)
        for k, cls in enumerate(c.size_classes):
            fields = [v for fld in cls.fields for v in (fld.offset, fld.width)]
            self.emit("class", k, cls.payload_size, cls.rnti_mask, cls.wake_position, cls.dormancy_bits, *fields,
                      cls.cif_valid, cls.cif_position)
        for r, entry in enumerate(c.rntis):
            self.emit("rnti", r, entry.enable, entry.ps_rnti, entry.value)
        self.emit("marker", wake_changed)
        self.active = self.shadow.copy()
        self.epoch = (self.epoch + 1) % 256
        self.hist_pending = self.hist_pending or wake_changed
        self.cover["marker"] += 1
        if wake_changed:
            self.cover["marker wake_changed"] += 1

    def reset(self, delay):
        self.emit("reset", delay)
        self.active = Config()
        self.epoch = 0
        self.hist_pending = False
        self.cover["reset"] += 1

    def command(self, cmd, flushed=False, measure=False):
        cmd.tag = self.tag
        self.tag = (self.tag + 1) % 256
        self.commands += 1
        self.emit("cmd", flushed, cmd.tag, cmd.slot, cmd.coreset, cmd.search_space_mask, cmd.cell_mask,
                  cmd.llr_base, cmd.wake_occasion, cmd.window_last, cmd.window_tag, measure)
        cfg = self.active
        result = model.generate(cfg, cmd)
        status = "FLUSHED" if flushed else result.status
        error = 0 if flushed else result.error
        raw = 0 if flushed else result.raw_count
        distinct = 0 if flushed else result.distinct_count
        cs = cfg.coresets[cmd.coreset] if cmd.coreset < len(cfg.coresets) else CoresetCfg()
        self.emit("info", STATUS_CODES[status], error, raw, distinct, self.hist_pending, self.epoch,
                  result.c_init_common, result.c_init_ue, LIST_LOG2.get(cfg.list_size, 0), cs.row_stride,
                  cs.num_cces)
        self.hist_pending = False
        self.cover[f"status {status}"] += 1
        self.cover[f"error {error}"] += 1
        if flushed:
            return result
        for cand in result.candidates:
            self.emit("cand", cand.raw_idx, KIND_CODES[cand.kind], cand.dup_of or 0, cand.ss_idx, cand.ss_mask,
                      cand.al_log2, cand.m, cand.size_class, cand.first_cce, cand.rnti_mask, cand.ue_scrambling,
                      cand.wake, cand.cell, cand.cell_mask)
        self.note(cfg, cmd, result)
        return result

    def note(self, cfg, cmd, result):
        """Count the corner cases this command reaches."""
        if result.status != model.STATUS_OK:
            return
        cs = cfg.coresets[cmd.coreset]
        n_cce = cs.num_cces
        y = model.y_value(cmd.coreset, cmd.slot, cfg.c_rnti)
        by_idx = {cand.raw_idx: cand for cand in result.candidates}
        if result.raw_count == model.MAX_RAW_CANDIDATES:
            self.cover["raw count 96 accepted"] += 1
        if result.distinct_count == model.MAX_DECODES:
            self.cover["64 decodes accepted"] += 1
        if not cmd.cell_mask & 1:
            self.cover["cell mask without the scheduling cell"] += 1
        if len({cand.cell for cand in result.candidates}) == NUM_CELLS:
            self.cover["four cells in one command"] += 1
        for s in range(len(cfg.search_spaces)):
            if cmd.search_space_mask >> s & 1:
                ss = cfg.search_spaces[s]
                self.cover["common set" if ss.common else "UE-specific set"] += 1
                for count in ss.num_candidates:
                    self.cover[f"count {count}"] += 1
                masked = model.entries(cfg, cmd, s)
                for al_log2 in range(len(LEVELS)):
                    largest = model.m_max(ss, al_log2)
                    if masked and largest > max(ss.entry(c)[1][al_log2] for c in masked):
                        self.cover["M_max from an entry outside the cell mask"] += 1
        originals = []
        for cand in result.candidates:
            level = 1 << cand.al_log2
            self.cover[f"{cand.kind} AL{level}"] += 1
            if cand.kind == model.INFEASIBLE:
                self.cover["infeasible L > N_CCE" if level > n_cce else "infeasible K > E"] += 1
                continue
            if cand.cell:
                self.cover["cross-carrier candidate"] += 1
            if cand.size_class >= 4:
                self.cover["size class 4 to 15"] += 1
            if cand.wake:
                self.cover["wake candidate"] += 1
            if cand.ue_scrambling:
                self.cover["UE-specific scrambling"] += 1
            ss = cfg.search_spaces[cand.ss_idx]
            count = ss.entry(cand.cell)[1][cand.al_log2]
            largest = model.m_max(ss, cand.al_log2)
            if largest > count:
                self.cover["M_max above the entry's count"] += 1
                if cand.cell == 0:
                    self.cover["M_max from a scheduled cell moves entry 0"] += 1
            span = n_cce // level
            offset = 0 if ss.common else y % span
            step = cand.m * n_cce // (level * largest)
            if offset + step >= span:
                self.cover["CCE wrap"] += 1
            elif offset + step + cand.n_ci >= span:
                self.cover["CCE wrap by n_CI"] += 1
            if cand.kind == model.DUPLICATE:
                owner = by_idx[cand.dup_of]
                self.cover["duplicate within set" if owner.ss_idx == cand.ss_idx else "duplicate across sets"] += 1
                if owner.cell != cand.cell:
                    self.cover["duplicate across cells"] += 1
                if owner.size_class != cand.size_class:
                    self.cover["equal payload sizes in two classes merged"] += 1
                if owner.own_wake and not owner.wake:
                    self.cover["wake flag cleared by a merge"] += 1
                continue
            for earlier in originals:
                if (earlier.first_cce, earlier.al_log2, earlier.payload_size, earlier.ue_scrambling) == \
                        (cand.first_cce, cand.al_log2, cand.payload_size, cand.ue_scrambling):
                    self.cover["equal payload sizes kept apart by a wake-up set"] += 1
            originals.append(cand)


# Random configuration
def random_coreset(rng):
    cs = CoresetCfg(enable=True)
    cs.num_groups = rng.choice([1, 1, 2, 3, rng.randint(1, 45), rng.randint(1, 45), 45])
    cs.duration = rng.randint(1, 3)
    cs.interleaved = rng.random() < 0.4
    cs.bundle_size = 6
    if cs.interleaved:
        sizes = [r for r in (2, 3, 6) if (cs.num_groups * cs.duration) % r == 0]
        if sizes:
            cs.interleaver_size = rng.choice(sizes)
            cs.shift_index = rng.randint(0, 274)
        else:
            cs.interleaved = False
    cs.scrambling_id_valid = rng.random() < 0.5
    cs.scrambling_id = rng.randint(0, 65535)
    return cs


def random_counts(rng, heavy=False):
    counts = []
    for _ in LEVELS:
        if heavy:
            counts.append(rng.randint(0, 8))
        else:
            counts.append(rng.choice([0, 0, 0, 1, 1, 2, 2, 3, 4, 6, 8]))
    return counts


def random_classes(rng, sized):
    """Class mask of one entry: mostly one or two classes with a payload size."""
    pick = rng.random()
    if pick < 0.05:
        return 0
    if pick < 0.6:
        return 1 << rng.choice(sized)
    if pick < 0.9:
        return 1 << rng.choice(sized) | 1 << rng.choice(sized)
    return sum(1 << k for k in rng.sample(sized, min(3, len(sized))))


def share_rnti(rng, cfg, ss, class_mask):
    """Give a set an RNTI in common with every class it monitors."""
    on = cfg.enabled_rnti_mask()
    for k in range(NUM_CLASSES):
        if class_mask >> k & 1 and not ss.rnti_mask & cfg.size_classes[k].rnti_mask & on:
            shared = [r for r in range(8) if (cfg.size_classes[k].rnti_mask & on) >> r & 1]
            ss.rnti_mask |= 1 << rng.choice(shared)


def random_config(rng):
    cfg = Config()
    cfg.numerology = rng.randint(0, 3)
    cfg.list_size = rng.choice([1, 2, 4, 8])
    cfg.cores = rng.randint(1, 2)
    cfg.cell_id = rng.randint(0, 1007)
    cfg.c_rnti = rng.choice([rng.randint(1, 65519), rng.randint(1, 65519), 1, 65535, 0])
    cfg.wake = WakeCfg(rng.random() < 0.6, rng.randint(0, 15), rng.random() < 0.5)
    enabled = []
    for p in range(3):
        if rng.random() < 0.8 or (p == 2 and not enabled):
            cfg.coresets[p] = random_coreset(rng)
            enabled.append(p)
        else:
            cfg.coresets[p] = CoresetCfg(enable=False, num_groups=rng.randint(0, 63), duration=rng.randint(0, 3))
    ps_done = False
    for r in range(8):
        entry = RntiCfg(rng.random() < 0.8, False, rng.randint(0, 65535))
        if entry.enable and not ps_done and rng.random() < 0.3:
            entry.ps_rnti = True
            ps_done = True
        cfg.rntis[r] = entry
    if not any(entry.enable for entry in cfg.rntis):
        cfg.rntis[0].enable = True
    on = [r for r in range(8) if cfg.rntis[r].enable]

    # Scheduled cells with distinct n_CI values
    for c, n_ci in zip(range(1, NUM_CELLS), rng.sample(range(1, 8), NUM_CELLS - 1)):
        cfg.cells[c] = CellCfg(rng.random() < 0.7, n_ci)

    # A few payload sizes shared by several classes, and some classes left without one
    sizes = [rng.choice([12, 140, rng.randint(12, 140), rng.randint(12, 90)]) for _ in range(4)]
    for k in range(NUM_CLASSES):
        mask = rng.randint(1, 255) | 1 << rng.choice(on)
        payload = rng.choice(sizes) if k < 4 or rng.random() < 0.7 else 0
        cfg.size_classes[k] = ClassCfg(payload_size=payload, rnti_mask=mask)
    sized = [k for k in range(NUM_CLASSES) if cfg.size_classes[k].payload_size]

    for s in range(10):
        ss = SearchSpaceCfg(enable=rng.random() < 0.8, coreset=rng.choice(enabled), common=rng.random() < 0.4,
                            wake_up=rng.random() < 0.25)
        ss.class_mask = random_classes(rng, sized)
        ss.rnti_mask = rng.randint(0, 255)
        share_rnti(rng, cfg, ss, ss.class_mask)
        ss.num_candidates = random_counts(rng, heavy=rng.random() < 0.2)
        for c in range(1, NUM_CELLS):
            if ss.common or not cfg.cells[c].configured or rng.random() < 0.4:
                continue
            entry = SsCellCfg(configured=True, class_mask=random_classes(rng, sized))
            # Sometimes more candidates than entry 0, so that M_max comes from this entry
            entry.num_candidates = [min(8, n + rng.randint(0, 3)) if rng.random() < 0.3 else rng.choice([0, 1, 2, n])
                                    for n in ss.num_candidates]
            share_rnti(rng, cfg, ss, entry.class_mask)
            ss.cells[c] = entry
        cfg.search_spaces[s] = ss
    return cfg


def random_cell_mask(rng, cfg):
    configured = cfg.configured_cell_mask()
    pick = rng.random()
    if pick < 0.03:
        return 0
    if pick < 0.1:
        return rng.randint(1, 15)
    if pick < 0.3:
        return configured
    mask = 0
    while not mask:
        mask = sum(1 << c for c in range(NUM_CELLS) if configured >> c & 1 and rng.random() < 0.6)
    return mask


def random_command(rng, cfg):
    cmd = Command()
    cmd.coreset = rng.choice([0, 1, 2, 0, 1, 2, 0, 1, 2, 3]) if rng.random() < 0.1 else \
        rng.choice([p for p in range(3) if cfg.coresets[p].enable])
    slots = 10 << cfg.numerology
    cmd.slot = rng.randint(0, slots - 1) if rng.random() < 0.95 else rng.randint(slots, 127) if slots < 128 else 0
    on_coreset = [s for s in range(10) if cfg.search_spaces[s].enable and cfg.search_spaces[s].coreset == cmd.coreset]
    mask = 0
    for s in on_coreset:
        if rng.random() < 0.4:
            mask |= 1 << s
    if not mask and on_coreset:
        mask = 1 << rng.choice(on_coreset)
    if rng.random() < 0.05:
        mask |= 1 << rng.randint(0, 9)
    if rng.random() < 0.03:
        mask = 0
    cmd.search_space_mask = mask
    cmd.cell_mask = random_cell_mask(rng, cfg)
    cs = cfg.coresets[cmd.coreset] if cmd.coreset < 3 else CoresetCfg()
    room = 1024 - cs.duration * cs.row_stride
    if rng.random() < 0.9 and room >= 0:
        cmd.llr_base = rng.randint(0, min(room, 1023))
    else:
        cmd.llr_base = rng.randint(min(max(room, 0), 1023), 1023)
    cmd.wake_occasion = rng.random() < 0.5
    cmd.window_last = rng.random() < 0.5
    cmd.window_tag = rng.randint(0, 255)
    return cmd


# Directed configurations
def base_config(num_groups=45, duration=3, id_valid=False):
    cfg = Config(numerology=1, list_size=8, cell_id=501, c_rnti=0x4A3B)
    cfg.wake = WakeCfg(True, 0, False)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=num_groups, duration=duration, bundle_size=6,
                                 scrambling_id_valid=id_valid, scrambling_id=0x1234)
    for r in range(8):
        cfg.rntis[r] = RntiCfg(True, r == 7, 0x1000 + r)
    for k in range(NUM_CLASSES):
        cfg.size_classes[k] = ClassCfg(payload_size=(40, 60, 80, 140)[k % 4], rnti_mask=1 << (k % 4) | 0x80)
    return cfg


def set_cfg(coreset=0, common=False, counts=(0, 0, 0, 0, 0), classes=1, rntis=0xFF, wake_up=False):
    return SearchSpaceCfg(enable=True, coreset=coreset, common=common, wake_up=wake_up, class_mask=classes,
                          rnti_mask=rntis, num_candidates=list(counts))


def cell_cfg(classes, counts):
    return SsCellCfg(configured=True, class_mask=classes, num_candidates=list(counts))


def cmd_for(mask, slot=3, coreset=0, llr_base=0, wake=False, cells=1):
    return Command(slot=slot, coreset=coreset, search_space_mask=mask, cell_mask=cells, llr_base=llr_base,
                   wake_occasion=wake, window_last=False, window_tag=5)


def directed(writer, rng):
    print("directed cases")
    # Every level, standard UE-specific counts, slots across the frame
    cfg = base_config(id_valid=True)
    cfg.search_spaces[0] = set_cfg(counts=(6, 6, 4, 2, 1), classes=0b0011)
    cfg.search_spaces[1] = set_cfg(common=True, counts=(0, 0, 4, 2, 1), classes=0b0001)
    writer.commit(cfg, wake_changed=True)
    for slot in (0, 1, 7, 19):
        writer.command(cmd_for(0b11, slot=slot))

    # Counts 0 to 8 at every level
    for count in range(9):
        cfg = base_config(num_groups=45, duration=3)
        cfg.search_spaces[0] = set_cfg(counts=(count, count, count, count, count), classes=0b0001)
        writer.commit(cfg)
        writer.command(cmd_for(0b1, slot=count))

    # Small CORESETs force repeats within a set and levels above N_CCE
    for groups, duration in ((1, 1), (1, 2), (2, 1), (1, 3), (3, 3)):
        cfg = base_config(num_groups=groups, duration=duration)
        cfg.search_spaces[0] = set_cfg(counts=(8, 8, 8, 8, 8), classes=0b0001)
        cfg.search_spaces[1] = set_cfg(common=True, counts=(8, 8, 4, 2, 1), classes=0b0001)
        writer.commit(cfg)
        writer.command(cmd_for(0b01, slot=2))
        writer.command(cmd_for(0b11, slot=5))

    # K > E at AL1 for large payloads
    cfg = base_config()
    cfg.search_spaces[0] = set_cfg(common=True, counts=(4, 4, 2, 1, 1), classes=0b1111)
    writer.commit(cfg)
    writer.command(cmd_for(0b1))

    # Duplicates across sets: common with common, and UE-specific with common
    for id_valid in (False, True):
        cfg = base_config(num_groups=2, duration=2, id_valid=id_valid)
        cfg.search_spaces[0] = set_cfg(common=True, counts=(0, 4, 2, 1, 0), classes=0b0011, rntis=0x01)
        cfg.search_spaces[3] = set_cfg(common=True, counts=(0, 4, 2, 1, 0), classes=0b0011, rntis=0x06,
                                       wake_up=True)
        cfg.search_spaces[5] = set_cfg(common=False, counts=(0, 6, 3, 1, 0), classes=0b0001, rntis=0x10)
        cfg.search_spaces[6] = set_cfg(common=True, counts=(0, 4, 2, 1, 0), classes=0b0011, rntis=0x80,
                                       wake_up=True)
        writer.commit(cfg, wake_changed=True)
        for mask in (0b0001001, 0b0101001, 0b1101001, 0b1001000):
            writer.command(cmd_for(mask, slot=4, wake=True))

    # Ten common sets, one class, four AL4, two AL8, one AL16 each
    cfg = base_config(num_groups=8, duration=2)
    for s in range(10):
        cfg.search_spaces[s] = set_cfg(common=True, counts=(0, 0, 4, 2, 1), classes=0b0001, rntis=1 << (s % 8))
    writer.commit(cfg)
    result = writer.command(cmd_for(0x3FF))
    if result.status != model.STATUS_OK or result.raw_count != 70 or result.distinct_count != 7:
        raise SystemExit("ten common sets case is not 70 raw, 7 decodes, accepted")
    writer.cover["ten common sets"] += 1

    # Raw limit: 96 accepted, 97 refused
    cfg = base_config(num_groups=45, duration=3)
    cfg.search_spaces[0] = set_cfg(common=True, counts=(8, 8, 8, 8, 0), classes=0b0011)
    cfg.search_spaces[1] = set_cfg(common=True, counts=(8, 8, 8, 8, 0), classes=0b0001)
    cfg.search_spaces[2] = set_cfg(common=True, counts=(1, 0, 0, 0, 0), classes=0b0001)
    writer.commit(cfg)
    writer.command(cmd_for(0b011))
    writer.command(cmd_for(0b111))

    # Decode limit: 64 accepted, 65 refused, both within 96 raw
    cfg = base_config(num_groups=45, duration=3)
    cfg.search_spaces[0] = set_cfg(counts=(8, 8, 8, 8, 0), classes=0b0011)
    cfg.search_spaces[1] = set_cfg(common=True, counts=(1, 0, 0, 0, 0), classes=0b0100)
    writer.commit(cfg)
    writer.command(cmd_for(0b01, slot=9))
    writer.command(cmd_for(0b11, slot=9))

    # Every command error, and the check order with several failing at once
    cfg = base_config(num_groups=45, duration=3)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=10, duration=1, bundle_size=6)
    cfg.search_spaces[0] = set_cfg(counts=(1, 1, 1, 1, 1), classes=0b0001)
    cfg.search_spaces[1] = set_cfg(coreset=1, counts=(1, 1, 1, 1, 1), classes=0b0001)
    cfg.search_spaces[2] = SearchSpaceCfg(enable=False, class_mask=1, rnti_mask=1, num_candidates=[1] * 5)
    writer.commit(cfg)
    stride = cfg.coresets[0].row_stride
    cases = [
        cmd_for(0b1, coreset=2),
        cmd_for(0b1, coreset=3),
        cmd_for(0b1, slot=20),
        cmd_for(0b1, slot=127, coreset=2),
        cmd_for(0),
        cmd_for(0, slot=20),
        cmd_for(0b10),
        cmd_for(0b101),
        cmd_for(0b11, llr_base=1023),
        cmd_for(0b1, llr_base=1024 - 3 * stride),
        cmd_for(0b1, llr_base=1025 - 3 * stride),
        cmd_for(0b10, coreset=1, llr_base=1023),
    ]
    for cmd in cases:
        writer.command(cmd)

    # Flushed commands, including an otherwise failing one
    writer.command(cmd_for(0b1), flushed=True)
    writer.command(cmd_for(0, coreset=3), flushed=True)
    writer.command(cmd_for(0b1))


def cross_carrier(writer):
    print("cross-carrier cases")
    # Three cells on one AL4 CCE set, equal payload sizes in classes 0, 4 and 8
    cfg = base_config(num_groups=2, duration=2)
    for c, n_ci in ((1, 1), (2, 2), (3, 5)):
        cfg.cells[c] = CellCfg(True, n_ci)
    cfg.search_spaces[0] = set_cfg(counts=(0, 0, 1, 0, 0), classes=1 << 0)
    cfg.search_spaces[0].cells[1] = cell_cfg(1 << 4, (0, 0, 1, 0, 0))
    cfg.search_spaces[0].cells[2] = cell_cfg(1 << 8 | 1 << 0, (0, 0, 1, 0, 0))
    cfg.search_spaces[0].cells[3] = cell_cfg(1 << 1, (0, 0, 1, 0, 0))
    cfg.search_spaces[1] = set_cfg(counts=(0, 0, 1, 0, 0), classes=1 << 12 | 1 << 1, wake_up=True)
    cfg.search_spaces[1].cells[2] = cell_cfg(1 << 4, (0, 0, 1, 0, 0))
    writer.commit(cfg)
    result = writer.command(cmd_for(0b1, cells=0b0111))
    if result.raw_count != 4 or result.distinct_count != 1 or result.candidates[0].cell_mask != 0b0111:
        raise SystemExit("equal payload sizes of three cells are not one decode")
    # A wake-up set in a wake-up occasion merges only within one class
    for wake in (False, True):
        writer.command(cmd_for(0b11, cells=0b1111, wake=wake))
        writer.command(cmd_for(0b10, cells=0b0101, wake=wake))

    # A cell left out of the mask still sets M_max for the others
    cfg = base_config(num_groups=45, duration=3, id_valid=True)
    for c, n_ci in ((1, 7), (2, 3), (3, 4)):
        cfg.cells[c] = CellCfg(True, n_ci)
    cfg.search_spaces[0] = set_cfg(counts=(2, 2, 2, 2, 1), classes=0b0001)
    cfg.search_spaces[0].cells[1] = cell_cfg(0b0010, (8, 8, 8, 4, 2))
    cfg.search_spaces[0].cells[3] = cell_cfg(0b0001, (1, 3, 2, 0, 0))
    cfg.search_spaces[1] = set_cfg(common=True, counts=(0, 0, 4, 2, 1), classes=0b0001)
    writer.commit(cfg)
    for cells in (0b0001, 0b1001, 0b0011, 0b0010, 0b1111, 0b0101, 0b1000):
        writer.command(cmd_for(0b11, slot=7, cells=cells))
    # Without the cross-carrier entries, entry 0 hashes with its own counts again
    plain = cfg.copy()
    plain.search_spaces[0].cells[1] = SsCellCfg()
    plain.search_spaces[0].cells[3] = SsCellCfg()
    writer.commit(plain)
    writer.command(cmd_for(0b11, slot=7, cells=0b0001))

    # n_CI moves candidates across the CORESET end
    cfg = base_config(num_groups=4, duration=1, id_valid=True)
    for c, n_ci in ((1, 1), (2, 6), (3, 7)):
        cfg.cells[c] = CellCfg(True, n_ci)
    cfg.search_spaces[2] = set_cfg(counts=(2, 1, 1, 0, 0), classes=0b0001)
    for c in range(1, NUM_CELLS):
        cfg.search_spaces[2].cells[c] = cell_cfg(1 << (4 * c + 1), (2, 1, 1, 0, 0))
    writer.commit(cfg)
    for slot in range(8):
        writer.command(cmd_for(0b100, slot=slot, cells=0b1111))

    # Sixteen classes in one entry, four payload sizes
    cfg = base_config(num_groups=16, duration=3)
    cfg.search_spaces[0] = set_cfg(common=True, counts=(0, 0, 0, 1, 1), classes=0xFFFF)
    cfg.search_spaces[4] = set_cfg(counts=(0, 0, 0, 2, 1), classes=0xF0F0, wake_up=True)
    cfg.cells[2] = CellCfg(True, 2)
    cfg.search_spaces[4].cells[2] = cell_cfg(0x0F0F, (0, 0, 0, 1, 1))
    writer.commit(cfg, wake_changed=True)
    for wake in (False, True):
        writer.command(cmd_for(0b10001, slot=1, cells=0b0101, wake=wake))
        writer.command(cmd_for(0b10000, slot=1, cells=0b0100, wake=wake))

    # Raw limit counted over the masked entries only
    cfg = base_config(num_groups=45, duration=3)
    cfg.cells[1] = CellCfg(True, 2)
    cfg.cells[2] = CellCfg(True, 5)
    cfg.search_spaces[0] = set_cfg(counts=(8, 8, 8, 8, 0), classes=0b0001)
    cfg.search_spaces[0].cells[1] = cell_cfg(0b0010, (8, 8, 8, 8, 0))
    cfg.search_spaces[0].cells[2] = cell_cfg(1 << 15, (8, 8, 8, 8, 1))
    writer.commit(cfg)
    for cells in (0b0111, 0b0011, 0b0110):
        writer.command(cmd_for(0b1, cells=cells))

    # Cell mask errors and their place in the check order
    cfg = base_config(num_groups=45, duration=3)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=10, duration=1, bundle_size=6)
    cfg.cells[2] = CellCfg(True, 3)
    cfg.search_spaces[0] = set_cfg(counts=(1, 1, 1, 1, 1), classes=0b0001)
    cfg.search_spaces[0].cells[2] = cell_cfg(0b0100, (1, 1, 0, 0, 0))
    cfg.search_spaces[1] = set_cfg(coreset=1, counts=(1, 1, 1, 1, 1), classes=0b0001)
    writer.commit(cfg)
    cases = [
        cmd_for(0b1, cells=0),
        cmd_for(0b1, cells=0b0010),
        cmd_for(0b1, cells=0b1001),
        cmd_for(0b1, cells=0b0101),
        cmd_for(0b1, cells=0b0100),
        cmd_for(0, cells=0),
        cmd_for(0b1, slot=20, cells=0),
        cmd_for(0b1, coreset=2, cells=0b1000),
        cmd_for(0b11, cells=0b1000),
        cmd_for(0b11, cells=0b0100),
        cmd_for(0b1, llr_base=1023, cells=0),
        cmd_for(0b10, coreset=1, cells=0b0110),
    ]
    for cmd in cases:
        writer.command(cmd)


def back_to_back(writer, rng):
    print("back-to-back commands with markers")
    writer.ready(100, 100, 0)
    for i in range(12):
        cfg = random_config(rng)
        writer.commit(cfg, wake_changed=rng.random() < 0.5)
        if i % 3 == 0:
            writer.commit(random_config(rng), wake_changed=False)
        writer.command(random_command(rng, writer.active), flushed=rng.random() < 0.2)
        writer.command(random_command(rng, writer.active))


def measured(writer):
    print("measured occasions of 64 and 96 candidates")
    writer.ready(100, 100, 0)
    cfg = base_config(num_groups=45, duration=3, id_valid=True)
    cfg.search_spaces[0] = set_cfg(counts=(8, 8, 8, 8, 0), classes=0b0011)
    writer.commit(cfg)
    result = writer.command(cmd_for(0b1, slot=11), measure=True)
    if result.raw_count != 64:
        raise SystemExit("measured occasion does not have 64 candidates")
    cfg.search_spaces[1] = set_cfg(common=True, counts=(8, 8, 8, 8, 0), classes=0b0011)
    cfg.search_spaces[2] = set_cfg(common=True, counts=(8, 8, 8, 8, 0), classes=0b0001)
    writer.commit(cfg)
    result = writer.command(cmd_for(0b110, slot=11), measure=True)
    if result.raw_count != 96 or result.distinct_count != 64:
        raise SystemExit("measured occasion does not have 96 candidates")

    # Four cells of one set, equal payload sizes in each cell's own class
    cfg = base_config(num_groups=18, duration=3)
    for c, n_ci in ((1, 1), (2, 3), (3, 4)):
        cfg.cells[c] = CellCfg(True, n_ci)
    cfg.search_spaces[0] = set_cfg(counts=(8, 8, 8, 0, 0), classes=1 << 0)
    for c in range(1, NUM_CELLS):
        cfg.search_spaces[0].cells[c] = cell_cfg(1 << (4 * c), (8, 8, 8, 0, 0))
    writer.commit(cfg)
    result = writer.command(cmd_for(0b1, slot=3, cells=0b1111), measure=True)
    if result.raw_count != 96 or result.distinct_count != 64 or \
            {cand.cell for cand in result.candidates} != set(range(NUM_CELLS)):
        raise SystemExit("measured four-cell occasion does not have 96 candidates and 64 decodes")


def reset_phase(writer, rng):
    print("resets in the middle of commands")
    writer.ready(80, 80, 1)
    for i in range(16):
        cfg = base_config(num_groups=rng.randint(1, 45), duration=rng.randint(1, 3), id_valid=rng.random() < 0.5)
        cfg.search_spaces[0] = set_cfg(counts=random_counts(rng, heavy=True), classes=0b0011)
        cfg.search_spaces[1] = set_cfg(common=True, counts=random_counts(rng), classes=0b0001)
        cfg.cells[1] = CellCfg(True, rng.randint(1, 7))
        cfg.search_spaces[0].cells[1] = cell_cfg(0b0100_0000, random_counts(rng))
        writer.commit(cfg, wake_changed=rng.random() < 0.5)
        writer.command(cmd_for(0b11, slot=rng.randint(0, 19), cells=rng.choice([0b0001, 0b0011, 0b0010])))
        if i % 4 == 3:
            writer.commit(cfg, wake_changed=True)
        else:
            writer.command(cmd_for(0b11, slot=rng.randint(0, 19)))
        writer.reset(rng.randint(0, 160))
        if i % 3 == 0:
            writer.command(cmd_for(0b1))


def random_phase(writer, rng, commands, cand_percent, occ_percent, gap):
    print(f"random phase: {commands} commands, ready {cand_percent}/{occ_percent} percent, gap {gap}")
    writer.ready(cand_percent, occ_percent, gap)
    for _ in range(commands):
        if rng.random() < 0.15 or writer.commands == 0:
            writer.commit(random_config(rng), wake_changed=rng.random() < 0.3)
        writer.command(random_command(rng, writer.active), flushed=rng.random() < 0.05)


REQUIRED = [
    "NORMAL AL1", "NORMAL AL2", "NORMAL AL4", "NORMAL AL8", "NORMAL AL16",
    "DUPLICATE AL16", "INFEASIBLE AL16",
    *(f"count {c}" for c in range(9)),
    "CCE wrap", "duplicate within set", "duplicate across sets", "common set", "UE-specific set",
    "infeasible L > N_CCE", "infeasible K > E", "UE-specific scrambling", "wake candidate", "wake flag cleared by a merge",
    "cross-carrier candidate", "size class 4 to 15", "duplicate across cells",
    "equal payload sizes in two classes merged", "equal payload sizes kept apart by a wake-up set",
    "M_max above the entry's count",
    "M_max from a scheduled cell moves entry 0", "M_max from an entry outside the cell mask", "CCE wrap by n_CI",
    "four cells in one command", "cell mask without the scheduling cell",
    *(f"error {e}" for e in range(9)),
    "status FLUSHED", "raw count 96 accepted", "64 decodes accepted", "ten common sets",
    "marker wake_changed", "reset",
]


def write_hash(path, rng):
    """Every CORESET and slot with edge and random C-RNTIs and n_CI values."""
    lines = []
    for coreset in range(3):
        for slot in range(80):
            for c_rnti in (0, 1, 65535, 65534, rng.randint(0, 65535), rng.randint(0, 65535)):
                num_cces = rng.choice([1, 2, 3, 135, rng.randint(1, 135), rng.randint(1, 135)])
                n_ci = [0] + rng.choice([[7, 6, 5], rng.sample(range(1, 8), 3), [rng.randint(0, 7) for _ in range(3)]])
                y = model.y_value(coreset, slot, c_rnti)
                offsets = [(y + n_ci[c]) % (num_cces >> j) if num_cces >> j else -1
                           for c in range(NUM_CELLS) for j in range(len(LEVELS))]
                lines.append(" ".join(str(v) for v in ("hash", coreset, slot, c_rnti, num_cces, *n_ci[1:], y,
                                                       *offsets)))
    Path(path).write_text("\n".join(lines) + "\nend\n", encoding="ascii")
    print(f"wrote {len(lines)} hashing cases to {path}")


def main():
    parser = argparse.ArgumentParser(description="candidate generator vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--commands", type=int, default=600)
    parser.add_argument("--out", required=True)
    parser.add_argument("--hash-out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    write_hash(args.hash_out, rng)
    writer = Writer()
    writer.ready(100, 100, 2)
    directed(writer, rng)
    writer.ready(60, 50, 3)
    directed(writer, rng)
    cross_carrier(writer)
    back_to_back(writer, rng)
    reset_phase(writer, rng)
    measured(writer)
    share = args.commands // 3
    random_phase(writer, rng, share, 100, 100, 1)
    random_phase(writer, rng, share, 70, 40, 2)
    random_phase(writer, rng, args.commands - 2 * share, 25, 25, 0)
    writer.emit("end")

    Path(args.out).write_text("\n".join(writer.lines) + "\n", encoding="ascii")
    print(f"wrote {writer.commands} commands to {args.out}")
    missing = [name for name in REQUIRED if writer.cover[name] == 0]
    for name in sorted(writer.cover):
        print(f"  cover {name}: {writer.cover[name]}")
    if missing:
        print("missing corner cases: " + ", ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()
