"""Configuration and occasion command, mirroring plw_cfg_t and plw_occ_cmd_t.

Config.to_registers() gives the shadow register image (address to 32-bit
value) and Config.from_registers() reads one back. Command.to_registers()
gives the CMD0 and CMD1 words.
"""

import copy
from dataclasses import dataclass, field

NUM_CORESETS = 3
NUM_SEARCH_SPACES = 10
NUM_SIZE_CLASSES = 4
NUM_RNTIS = 8
NUM_FIELDS = 4
NUM_LEVELS = 5

REG_GLOBAL = 0x100
REG_C_RNTI = 0x104
REG_WAKE_CTRL = 0x108
REG_CORESET_BASE = 0x140
REG_SEARCH_SPACE_BASE = 0x200
REG_CLASS_BASE = 0x300
REG_RNTI_BASE = 0x380
CORESET_STRIDE = 16
SEARCH_SPACE_STRIDE = 16
CLASS_STRIDE = 32
RNTI_STRIDE = 4


def _bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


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
class SearchSpaceCfg:
    enable: bool = False
    coreset: int = 0
    common: bool = False
    wake_up: bool = False
    class_mask: int = 0
    rnti_mask: int = 0
    num_candidates: list = field(default_factory=lambda: [0] * NUM_LEVELS)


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


@dataclass
class RntiCfg:
    enable: bool = False
    ps_rnti: bool = False
    value: int = 0


@dataclass
class Config:
    numerology: int = 0
    list_size: int = 0
    cell_id: int = 0
    c_rnti: int = 0
    wake: WakeCfg = field(default_factory=WakeCfg)
    coresets: list = field(default_factory=lambda: [CoresetCfg() for _ in range(NUM_CORESETS)])
    search_spaces: list = field(default_factory=lambda: [SearchSpaceCfg() for _ in range(NUM_SEARCH_SPACES)])
    size_classes: list = field(default_factory=lambda: [ClassCfg() for _ in range(NUM_SIZE_CLASSES)])
    rntis: list = field(default_factory=lambda: [RntiCfg() for _ in range(NUM_RNTIS)])

    def copy(self):
        return copy.deepcopy(self)

    def enabled_rnti_mask(self):
        return sum(1 << r for r, entry in enumerate(self.rntis) if entry.enable)

    def to_registers(self):
        """Shadow register image: {address: value} for every configuration register."""
        image = {
            REG_GLOBAL: (self.numerology & 3) | (self.list_size & 0xF) << 4 | (self.cell_id & 0x3FF) << 16,
            REG_C_RNTI: self.c_rnti & 0xFFFF,
            REG_WAKE_CTRL: int(self.wake.enable) | (self.wake.budget & 0xF) << 4 | int(self.wake.default_wake) << 8,
        }
        for p, cs in enumerate(self.coresets):
            base = REG_CORESET_BASE + CORESET_STRIDE * p
            image[base] = ((cs.num_groups & 0x3F) | (cs.duration & 3) << 8 | int(cs.interleaved) << 12
                           | (cs.bundle_size & 7) << 16 | (cs.interleaver_size & 7) << 20 | int(cs.enable) << 31)
            image[base + 4] = cs.shift_index & 0x1FF
            image[base + 8] = (cs.scrambling_id & 0xFFFF) | int(cs.scrambling_id_valid) << 31
        for s, ss in enumerate(self.search_spaces):
            base = REG_SEARCH_SPACE_BASE + SEARCH_SPACE_STRIDE * s
            image[base] = ((ss.coreset & 3) | int(ss.common) << 4 | int(ss.wake_up) << 5 | (ss.class_mask & 0xF) << 8
                           | (ss.rnti_mask & 0xFF) << 16 | int(ss.enable) << 31)
            image[base + 4] = sum((count & 0xF) << (4 * j) for j, count in enumerate(ss.num_candidates))
        for c, cls in enumerate(self.size_classes):
            base = REG_CLASS_BASE + CLASS_STRIDE * c
            image[base] = ((cls.payload_size & 0xFF) | (cls.rnti_mask & 0xFF) << 8 | (cls.wake_position & 0xFF) << 16
                           | (cls.dormancy_bits & 7) << 24)
            for f, fld in enumerate(cls.fields):
                image[base + 4 + 4 * f] = (fld.offset & 0xFF) | (fld.width & 0x3F) << 8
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
        cfg.c_rnti = _bits(word(REG_C_RNTI), 0, 16)
        value = word(REG_WAKE_CTRL)
        cfg.wake = WakeCfg(bool(value & 1), _bits(value, 4, 4), bool(_bits(value, 8, 1)))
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
            counts = word(base + 4)
            cfg.search_spaces[s] = SearchSpaceCfg(
                enable=bool(_bits(value, 31, 1)), coreset=_bits(value, 0, 2), common=bool(_bits(value, 4, 1)),
                wake_up=bool(_bits(value, 5, 1)), class_mask=_bits(value, 8, 4), rnti_mask=_bits(value, 16, 8),
                num_candidates=[_bits(counts, 4 * j, 4) for j in range(NUM_LEVELS)])
        for c in range(NUM_SIZE_CLASSES):
            base = REG_CLASS_BASE + CLASS_STRIDE * c
            value = word(base)
            cfg.size_classes[c] = ClassCfg(
                payload_size=_bits(value, 0, 8), rnti_mask=_bits(value, 8, 8), wake_position=_bits(value, 16, 8),
                dormancy_bits=_bits(value, 24, 3),
                fields=[FieldCfg(_bits(word(base + 4 + 4 * f), 0, 8), _bits(word(base + 4 + 4 * f), 8, 6))
                        for f in range(NUM_FIELDS)])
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
    llr_base: int = 0
    wake_occasion: bool = False
    window_last: bool = False
    window_tag: int = 0

    def to_registers(self):
        """(CMD0, CMD1) words."""
        cmd0 = ((self.tag & 0xFF) | (self.slot & 0x7F) << 8 | (self.coreset & 3) << 16
                | int(self.wake_occasion) << 20 | int(self.window_last) << 21 | (self.window_tag & 0xFF) << 24)
        cmd1 = (self.search_space_mask & 0x3FF) | (self.llr_base & 0x3FF) << 16
        return cmd0, cmd1

    @classmethod
    def from_registers(cls, cmd0, cmd1):
        return cls(tag=_bits(cmd0, 0, 8), slot=_bits(cmd0, 8, 7), coreset=_bits(cmd0, 16, 2),
                   search_space_mask=_bits(cmd1, 0, 10), llr_base=_bits(cmd1, 16, 10),
                   wake_occasion=bool(_bits(cmd0, 20, 1)), window_last=bool(_bits(cmd0, 21, 1)),
                   window_tag=_bits(cmd0, 24, 8))
