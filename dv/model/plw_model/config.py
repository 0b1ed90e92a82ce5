"""Configuration and occasion command, mirroring plw_cfg_t and plw_occ_cmd_t.

Config.to_registers() gives the shadow register image (address to 32-bit
value) and Config.from_registers() reads one back. Command.to_registers()
gives the CMD0 and CMD1 words. A Command's cell_mask defaults to the
scheduling cell alone.
"""

import copy
from dataclasses import dataclass, field

NUM_CORESETS = 3
NUM_SEARCH_SPACES = 10
NUM_SIZE_CLASSES = 16
NUM_CELLS = 4
NUM_RNTIS = 8
NUM_FIELDS = 4
NUM_LEVELS = 5

REG_GLOBAL = 0x100
REG_C_RNTI = 0x104
REG_WAKE_CTRL = 0x108
REG_CELL_BASE = 0x110
REG_CORESET_BASE = 0x140
REG_SEARCH_SPACE_BASE = 0x200
REG_RNTI_BASE = 0x380
REG_CLASS_BASE = 0x400
REG_SS_CELL_BASE = 0x600
CELL_STRIDE = 4
CORESET_STRIDE = 16
SEARCH_SPACE_STRIDE = 16
CLASS_STRIDE = 32
RNTI_STRIDE = 4
SS_CELL_SET_STRIDE = 32
SS_CELL_STRIDE = 8


def _bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def _counts_word(counts):
    return sum((count & 0xF) << (4 * j) for j, count in enumerate(counts))


def _counts(word):
    return [_bits(word, 4 * j, 4) for j in range(NUM_LEVELS)]


@dataclass
class WakeCfg:
    enable: bool = False
    budget: int = 0
    default_wake: bool = False


@dataclass
class CoresetCfg:
    enable: bool = False
    num_groups: int = 0
    duration: int = 0
    interleaved: bool = False
    bundle_size: int = 0
    interleaver_size: int = 0
    shift_index: int = 0
    scrambling_id_valid: bool = False
    scrambling_id: int = 0

    @property
    def num_prbs(self):
        return 6 * self.num_groups

    @property
    def num_cces(self):
        return self.num_groups * self.duration

    @property
    def row_stride(self):
        return self.num_prbs + (self.num_prbs + 7) // 8


@dataclass
class CellCfg:
    """Scheduled-cell entry c of the cell table (CELL register, entries 1 to 3)."""

    configured: bool = False
    n_ci: int = 0


@dataclass
class SsCellCfg:
    """Cross-carrier entry c of a search space set (SS_CELL_CFG and SS_CELL_COUNTS)."""

    configured: bool = False
    class_mask: int = 0
    num_candidates: list = field(default_factory=lambda: [0] * NUM_LEVELS)


@dataclass
class SearchSpaceCfg:
    """One search space set.

    class_mask (SS_CLASSES) and num_candidates (SS_COUNTS) belong to entry
    0, the scheduling cell. cells[c] for c = 1 to 3 are the cross-carrier
    entries. cells[0] stands for no register and must keep its default.
    """

    enable: bool = False
    coreset: int = 0
    common: bool = False
    wake_up: bool = False
    class_mask: int = 0
    rnti_mask: int = 0
    num_candidates: list = field(default_factory=lambda: [0] * NUM_LEVELS)
    cells: list = field(default_factory=lambda: [SsCellCfg() for _ in range(NUM_CELLS)])

    def entry(self, c):
        """(configured, counts per level, class mask) of entry c; entry 0 always takes part."""
        if c == 0:
            return True, self.num_candidates, self.class_mask
        cell = self.cells[c]
        return cell.configured, cell.num_candidates, cell.class_mask

    def configured_entries(self):
        """Entries that take part when masked, entry 0 included."""
        return [c for c in range(NUM_CELLS) if self.entry(c)[0]]


@dataclass
class FieldCfg:
    offset: int = 0
    width: int = 0


@dataclass
class ClassCfg:
    payload_size: int = 0
    rnti_mask: int = 0
    fields: list = field(default_factory=lambda: [FieldCfg() for _ in range(NUM_FIELDS)])
    wake_position: int = 0
    dormancy_bits: int = 0
    cif_valid: bool = False
    cif_position: int = 0


@dataclass
class RntiCfg:
    enable: bool = False
    ps_rnti: bool = False
    value: int = 0


@dataclass
class Config:
    """Shadow or active configuration.

    cores defaults to 1, so a configuration written without it keeps the
    meaning it had with one decoder. cells[0] is the scheduling cell, which
    has n_CI = 0 and no register, and must keep its default.
    """

    numerology: int = 0
    list_size: int = 0
    cores: int = 1
    cell_id: int = 0
    c_rnti: int = 0
    wake: WakeCfg = field(default_factory=WakeCfg)
    cells: list = field(default_factory=lambda: [CellCfg() for _ in range(NUM_CELLS)])
    coresets: list = field(default_factory=lambda: [CoresetCfg() for _ in range(NUM_CORESETS)])
    search_spaces: list = field(default_factory=lambda: [SearchSpaceCfg() for _ in range(NUM_SEARCH_SPACES)])
    size_classes: list = field(default_factory=lambda: [ClassCfg() for _ in range(NUM_SIZE_CLASSES)])
    rntis: list = field(default_factory=lambda: [RntiCfg() for _ in range(NUM_RNTIS)])

    def copy(self):
        return copy.deepcopy(self)

    def enabled_rnti_mask(self):
        return sum(1 << r for r, entry in enumerate(self.rntis) if entry.enable)

    def n_ci(self, c):
        """n_CI of scheduled-cell entry c (0 for the scheduling cell)."""
        return 0 if c == 0 else self.cells[c].n_ci

    def configured_cell_mask(self):
        """Entries of the cell table that are configured, with bit 0 for the scheduling cell."""
        return 1 | sum(1 << c for c in range(1, NUM_CELLS) if self.cells[c].configured)

    def to_registers(self):
        """Shadow register image: {address: value} for every configuration register."""
        # Entry 0 has no register, so a change to it would be lost
        if self.cells[0] != CellCfg() or any(ss.cells[0] != SsCellCfg() for ss in self.search_spaces):
            raise ValueError("entry 0 of the cell tables is the scheduling cell and has no register")
        image = {
            REG_GLOBAL: ((self.numerology & 3) | (self.list_size & 0xF) << 4 | (self.cell_id & 0x3FF) << 16
                         | (self.cores & 3) << 28),
            REG_C_RNTI: self.c_rnti & 0xFFFF,
            REG_WAKE_CTRL: int(self.wake.enable) | (self.wake.budget & 0xF) << 4 | int(self.wake.default_wake) << 8,
        }
        for c in range(1, NUM_CELLS):
            cell = self.cells[c]
            image[REG_CELL_BASE + CELL_STRIDE * c] = (cell.n_ci & 7) | int(cell.configured) << 31
        for p, cs in enumerate(self.coresets):
            base = REG_CORESET_BASE + CORESET_STRIDE * p
            image[base] = ((cs.num_groups & 0x3F) | (cs.duration & 3) << 8 | int(cs.interleaved) << 12
                           | (cs.bundle_size & 7) << 16 | (cs.interleaver_size & 7) << 20 | int(cs.enable) << 31)
            image[base + 4] = cs.shift_index & 0x1FF
            image[base + 8] = (cs.scrambling_id & 0xFFFF) | int(cs.scrambling_id_valid) << 31
        for s, ss in enumerate(self.search_spaces):
            base = REG_SEARCH_SPACE_BASE + SEARCH_SPACE_STRIDE * s
            image[base] = ((ss.coreset & 3) | int(ss.common) << 4 | int(ss.wake_up) << 5
                           | (ss.rnti_mask & 0xFF) << 16 | int(ss.enable) << 31)
            image[base + 4] = _counts_word(ss.num_candidates)
            image[base + 8] = ss.class_mask & 0xFFFF
            for c in range(1, NUM_CELLS):
                entry = ss.cells[c]
                cell_base = REG_SS_CELL_BASE + SS_CELL_SET_STRIDE * s + SS_CELL_STRIDE * c
                image[cell_base] = (entry.class_mask & 0xFFFF) | int(entry.configured) << 31
                image[cell_base + 4] = _counts_word(entry.num_candidates)
        for c, cls in enumerate(self.size_classes):
            base = REG_CLASS_BASE + CLASS_STRIDE * c
            image[base] = ((cls.payload_size & 0xFF) | (cls.rnti_mask & 0xFF) << 8 | (cls.wake_position & 0xFF) << 16
                           | (cls.dormancy_bits & 7) << 24)
            for f, fld in enumerate(cls.fields):
                image[base + 4 + 4 * f] = (fld.offset & 0xFF) | (fld.width & 0x3F) << 8
            image[base + 20] = (cls.cif_position & 0xFF) | int(cls.cif_valid) << 31
        for r, entry in enumerate(self.rntis):
            image[REG_RNTI_BASE + RNTI_STRIDE * r] = ((entry.value & 0xFFFF) | int(entry.enable) << 16
                                                      | int(entry.ps_rnti) << 17)
        return image

    @classmethod
    def from_registers(cls, image):
        """Build a Config from a register image (missing registers read as zero)."""
        def word(address):
            return image.get(address, 0)

        cfg = cls()
        value = word(REG_GLOBAL)
        cfg.numerology = _bits(value, 0, 2)
        cfg.list_size = _bits(value, 4, 4)
        cfg.cell_id = _bits(value, 16, 10)
        cfg.cores = _bits(value, 28, 2)
        cfg.c_rnti = _bits(word(REG_C_RNTI), 0, 16)
        value = word(REG_WAKE_CTRL)
        cfg.wake = WakeCfg(bool(value & 1), _bits(value, 4, 4), bool(_bits(value, 8, 1)))
        for c in range(1, NUM_CELLS):
            value = word(REG_CELL_BASE + CELL_STRIDE * c)
            cfg.cells[c] = CellCfg(bool(_bits(value, 31, 1)), _bits(value, 0, 3))
        for p in range(NUM_CORESETS):
            base = REG_CORESET_BASE + CORESET_STRIDE * p
            value = word(base)
            scrambling = word(base + 8)
            cfg.coresets[p] = CoresetCfg(
                enable=bool(_bits(value, 31, 1)), num_groups=_bits(value, 0, 6), duration=_bits(value, 8, 2),
                interleaved=bool(_bits(value, 12, 1)), bundle_size=_bits(value, 16, 3),
                interleaver_size=_bits(value, 20, 3), shift_index=_bits(word(base + 4), 0, 9),
                scrambling_id_valid=bool(_bits(scrambling, 31, 1)), scrambling_id=_bits(scrambling, 0, 16))
        for s in range(NUM_SEARCH_SPACES):
            base = REG_SEARCH_SPACE_BASE + SEARCH_SPACE_STRIDE * s
            value = word(base)
            cells = [SsCellCfg()]
            for c in range(1, NUM_CELLS):
                cell_base = REG_SS_CELL_BASE + SS_CELL_SET_STRIDE * s + SS_CELL_STRIDE * c
                cells.append(SsCellCfg(configured=bool(_bits(word(cell_base), 31, 1)),
                                       class_mask=_bits(word(cell_base), 0, 16),
                                       num_candidates=_counts(word(cell_base + 4))))
            cfg.search_spaces[s] = SearchSpaceCfg(
                enable=bool(_bits(value, 31, 1)), coreset=_bits(value, 0, 2), common=bool(_bits(value, 4, 1)),
                wake_up=bool(_bits(value, 5, 1)), class_mask=_bits(word(base + 8), 0, 16),
                rnti_mask=_bits(value, 16, 8), num_candidates=_counts(word(base + 4)), cells=cells)
        for c in range(NUM_SIZE_CLASSES):
            base = REG_CLASS_BASE + CLASS_STRIDE * c
            value = word(base)
            cfg.size_classes[c] = ClassCfg(
                payload_size=_bits(value, 0, 8), rnti_mask=_bits(value, 8, 8), wake_position=_bits(value, 16, 8),
                dormancy_bits=_bits(value, 24, 3),
                fields=[FieldCfg(_bits(word(base + 4 + 4 * f), 0, 8), _bits(word(base + 4 + 4 * f), 8, 6))
                        for f in range(NUM_FIELDS)],
                cif_valid=bool(_bits(word(base + 20), 31, 1)), cif_position=_bits(word(base + 20), 0, 8))
        for r in range(NUM_RNTIS):
            value = word(REG_RNTI_BASE + RNTI_STRIDE * r)
            cfg.rntis[r] = RntiCfg(bool(_bits(value, 16, 1)), bool(_bits(value, 17, 1)), _bits(value, 0, 16))
        return cfg


@dataclass
class Command:
    tag: int = 0
    slot: int = 0
    coreset: int = 0
    search_space_mask: int = 0
    cell_mask: int = 1
    llr_base: int = 0
    wake_occasion: bool = False
    window_last: bool = False
    window_tag: int = 0

    def to_registers(self):
        """(CMD0, CMD1) words."""
        cmd0 = ((self.tag & 0xFF) | (self.slot & 0x7F) << 8 | (self.coreset & 3) << 16
                | int(self.wake_occasion) << 20 | int(self.window_last) << 21 | (self.window_tag & 0xFF) << 24)
        cmd1 = (self.search_space_mask & 0x3FF) | (self.llr_base & 0x3FF) << 16 | (self.cell_mask & 0xF) << 28
        return cmd0, cmd1

    @classmethod
    def from_registers(cls, cmd0, cmd1):
        return cls(tag=_bits(cmd0, 0, 8), slot=_bits(cmd0, 8, 7), coreset=_bits(cmd0, 16, 2),
                   search_space_mask=_bits(cmd1, 0, 10), cell_mask=_bits(cmd1, 28, 4), llr_base=_bits(cmd1, 16, 10),
                   wake_occasion=bool(_bits(cmd0, 20, 1)), window_last=bool(_bits(cmd0, 21, 1)),
                   window_tag=_bits(cmd0, 24, 8))
