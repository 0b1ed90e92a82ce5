"""Transaction-level model of the whole Plaster-WUS block.

Usage from a testbench::

    block = Block()                      # state after reset
    block = Block(list_max=2)            # the same for a build with LIST_MAX = 2 (1, 2 or 4)
    block = Block(queue_depth=4)         # or with OCC_QUEUE_DEPTH = 4
    block = Block(dec_cores=1)           # or with DEC_CORES = 1 (the commit check only)
    block.llr_buffer = image             # (1024, 16) int8, snapshot at each push
    result = block.apb_write(address, data, strb=0xF)
    result = block.apb_read(address)     # result.data, result.mask, result.pslverr
    block.drain()                        # run every queued entry to completion
    block.records, block.decisions, block.releases

The model keeps accepted queue entries (commands and commit markers) in its
own queue until drain() runs them in order, as the block does when it has
all the time it needs. Results are appended to:

* records: Record(kind 'DCI' or 'SUMMARY', tag, words, cores), eight 64-bit
  words in ring order, with GLOBAL.CORES of the epoch that made them; record i since the last ring reset goes to slot
  i mod 2^RING_SIZE (ring_address(i));
* decisions: Decision(wake, dormancy, dormancy_valid, window_tag, from_hit)
  in sideband order;
* releases: LLR_RELEASE tags in order;
* trials: Trial(tag, raw_idx, outcome) of every decode, in issue order.

Call drain() at a point where the design has finished every command it was
given (for example once the testbench has seen the summary of the last
pushed command). Between drains, results that depend on how far the design
has progressed are uncertain. For those the model takes an observation from
the testbench:

* apb_write(..., dut_pslverr=x) for a push, a commit or a RING_BASE or
  RING_SIZE write whose outcome depends on progress (queue level, pending
  commit, writer idle): the model follows x where its own state cannot
  decide, and counts a contradiction in mismatches where it can;
* flush(in_queue=n) (or apb_write(..., flush_in_queue=n)) marks only the n
  youngest undrained commands as flushed; by default every undrained
  command is flushed, which is exact when the design has popped nothing
  since the last drain;
* apb_write(..., abort_completed=n, abort_window=w) aborts the oldest
  undrained, unflushed command with the tag after n of its decodes have
  returned their outcome; with n None the abort is taken to have missed (the
  list was not built yet or the summary was already made). A younger command
  with the tag is left alone, also when the oldest one cannot take the
  abort. w tells whether the abort came after the place of the command's
  first wake-up try, where WINDOW is given. It is needed only where n cannot
  tell, for a command that meets a decided window with no normal decode or
  with fewer outcomes than normal decodes, and drain() raises ValueError
  where it is missing. FOUND and BUDGET survive with the outcome that
  decided them.

apb_read() returns ApbResult(pslverr, data, mask); only bits set in mask are
predicted. Registers that follow progress (STATUS, the OCC_DONE,
LLR_RELEASE and WAKE bits of INT_STATUS, LLR_RELEASE, QUEUE_STATUS,
RING_WR_PTR and the counters) are predicted only while the model's queue is
empty, for a design that has finished everything drained so far. RING_FULL and
AXI_ERROR of INT_STATUS are never predicted. The model does not see AXI
responses, so the AXI_ERROR register is predicted only from what the
testbench tells it: axi_error_injected() makes it unknown until
axi_error_seen(index) reports the halt on the slot with pointer value
index, and a CTRL write with AXI_ERROR_CLEAR then clears HALTED (INDEX is
left unpredicted after the clear). While the writer is seen halted,
RING_WR_PTR stays at INDEX, and OCC_DONE is set only by the summaries in
slots before it. Summaries made between an injected error and the halt or
the next sync set OCC_DONE when the model learns that the pointer has passed
them (written()), and OCC_DONE is not predicted until then. irq() gives the
interrupt level from the predicted INT_STATUS.
"""

from dataclasses import dataclass

import numpy as np

from . import candidates as cand_mod
from . import decoder, fetch, polar, scramble
from .config import NUM_CELLS, NUM_SIZE_CLASSES, Command, Config

OCC_QUEUE_DEPTH = 8
LIST_MAX = 8
DEC_CORES = 2
DECODE_CACHE_SIZE = 4096
HISTORY_DEPTH = 4
BLOCK_ID = 0x504C5701
RECORD_BYTES = 64

REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_INT_STATUS = 0x00C
REG_INT_ENABLE = 0x010
REG_CFG_ERROR = 0x014
REG_LLR_RELEASE = 0x018
REG_QUEUE_STATUS = 0x01C
REG_CMD0 = 0x020
REG_CMD1 = 0x024
REG_CMD_PUSH = 0x02C
REG_RING_BASE = 0x040
REG_RING_SIZE = 0x044
REG_RING_RD_PTR = 0x048
REG_RING_WR_PTR = 0x04C
REG_AXI_ERROR = 0x050
REG_CLK_CTRL = 0x054
REG_CNT_OCCASIONS = 0x060
REG_CNT_TRIALS = 0x064
REG_CNT_HITS = 0x068
REG_CNT_DECISIONS = 0x06C

INT_OCC_DONE = 0
INT_LLR_RELEASE = 1
INT_QUEUE_OVERFLOW = 2
INT_CFG_ERROR = 3
INT_AXI_ERROR = 4
INT_RING_FULL = 5
INT_WAKE = 6
INT_MASK = 0x7F
INT_PREDICTED = INT_MASK & ~(1 << INT_AXI_ERROR | 1 << INT_RING_FULL)

CTRL_COMMIT = 1 << 0
CTRL_FLUSH = 1 << 1
CTRL_ABORT = 1 << 2
CTRL_AXI_ERROR_CLEAR = 1 << 3

CFG_PENDING = 15


@dataclass(frozen=True)
class RegisterField:
    """Bits low to low + width - 1 of a register word."""

    low: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low

    def place(self, value):
        return (int(value) & ((1 << self.width) - 1)) << self.low

    def take(self, word):
        return (word >> self.low) & ((1 << self.width) - 1)


# Field layout of CFG_ERROR, AXI_ERROR and CLK_CTRL
CFG_ERROR_CODE = RegisterField(0, 5)
CFG_ERROR_INDEX = RegisterField(8, 4)
AXI_ERROR_HALTED = RegisterField(0, 1)
AXI_ERROR_INDEX = RegisterField(16, 16)
CLK_CTRL_FORCE_CLOCK = RegisterField(0, 1)
CLK_CTRL_HOLDOFF = RegisterField(8, 8)

REGISTER_FIELDS = {
    "CFG_ERROR": {"CODE": CFG_ERROR_CODE, "INDEX": CFG_ERROR_INDEX},
    "AXI_ERROR": {"HALTED": AXI_ERROR_HALTED, "INDEX": AXI_ERROR_INDEX},
    "CLK_CTRL": {"FORCE_CLOCK": CLK_CTRL_FORCE_CLOCK, "HOLDOFF": CLK_CTRL_HOLDOFF},
}

STATUS_CODES = {"OK": 0, "CMD_ERROR": 1, "FLUSHED": 2, "ABORTED": 3}
DISPOSITIONS = {"HIT": 1, "CRC_FAIL": 2, "EARLY_STOP": 3, "DUPLICATE": 4, "INFEASIBLE": 5,
                "FOUND": 6, "BUDGET": 7, "WINDOW": 8, "ABORTED": 9}

# Writable bits of the read-write and shadow registers
_CONTROL_MASKS = {
    REG_INT_ENABLE: INT_MASK,
    REG_CMD0: 0xFF337FFF,
    REG_CMD1: 0xF3FF03FF,
    REG_RING_BASE: 0xFFFFFFC0,
    REG_RING_SIZE: 0xF,
    REG_RING_RD_PTR: 0xFFFF,
    REG_CLK_CTRL: CLK_CTRL_FORCE_CLOCK.mask | CLK_CTRL_HOLDOFF.mask,
}
_READ_ONLY = {REG_ID, REG_STATUS, REG_CFG_ERROR, REG_LLR_RELEASE, REG_QUEUE_STATUS, REG_RING_WR_PTR,
              REG_AXI_ERROR, REG_CNT_OCCASIONS, REG_CNT_TRIALS, REG_CNT_HITS, REG_CNT_DECISIONS}
_WRITE_ONLY = {REG_CTRL, REG_CMD_PUSH}


# Bits still predicted while commands wait for drain()
_PROGRESS = {
    REG_STATUS: 0,
    REG_INT_STATUS: 1 << INT_QUEUE_OVERFLOW | 1 << INT_CFG_ERROR,
    REG_LLR_RELEASE: 0,
    REG_QUEUE_STATUS: 0,
    REG_RING_WR_PTR: 0,
    REG_CNT_OCCASIONS: 0,
    REG_CNT_TRIALS: 0,
    REG_CNT_HITS: 0,
    REG_CNT_DECISIONS: 0,
}


def _shadow_masks():
    masks = {0x100: 0x33FF00F3, 0x104: 0xFFFF, 0x108: 0x1F1}
    for c in range(1, 4):
        masks[0x110 + 4 * c] = 0x80000007
    for p in range(3):
        base = 0x140 + 16 * p
        masks[base] = 0x8077133F
        masks[base + 4] = 0x1FF
        masks[base + 8] = 0x8000FFFF
    for s in range(10):
        base = 0x200 + 16 * s
        masks[base] = 0x80FF0033
        masks[base + 4] = 0xFFFFF
        masks[base + 8] = 0xFFFF
        for c in range(1, 4):
            masks[0x600 + 32 * s + 8 * c] = 0x8000FFFF
            masks[0x604 + 32 * s + 8 * c] = 0xFFFFF
    for r in range(8):
        masks[0x380 + 4 * r] = 0x3FFFF
    for c in range(16):
        base = 0x400 + 32 * c
        masks[base] = 0x07FFFFFF
        for f in range(4):
            masks[base + 4 + 4 * f] = 0x3FFF
        masks[base + 20] = 0x800000FF
    return masks


SHADOW_MASKS = _shadow_masks()


@dataclass
class ApbResult:
    pslverr: bool
    data: int = 0
    mask: int = 0xFFFFFFFF


@dataclass
class Record:
    kind: str
    tag: int
    words: list
    cores: int = 0

    def to_bytes(self):
        return b"".join(int(w).to_bytes(8, "little") for w in self.words)


@dataclass
class Decision:
    wake: bool
    dormancy: int
    dormancy_valid: bool
    window_tag: int
    from_hit: bool


@dataclass
class Trial:
    tag: int
    raw_idx: int
    outcome: object


@dataclass
class _Entry:
    marker: bool
    command: Command | None = None
    config: Config | None = None
    wake_changed: bool = False
    flushed: bool = False
    buffer: np.ndarray | None = None
    abort_completed: int | None = None
    abort_window: bool | None = None


@dataclass
class _Window:
    tag: int | None = None
    decided: bool = False
    by_hit: bool = False
    previous_by_hit: bool = False


def check_config(cfg, list_max=LIST_MAX, dec_cores=DEC_CORES):
    """(code, index) of the first failing configuration check, or (0, 0), for a build whose
    largest list size is list_max and that has dec_cores decoder cores."""
    coresets = [(p, cs) for p, cs in enumerate(cfg.coresets) if cs.enable]
    sets = [(s, ss) for s, ss in enumerate(cfg.search_spaces) if ss.enable]
    cross = [(s, ss, c) for s, ss in sets for c in range(1, NUM_CELLS) if ss.cells[c].configured]
    classes = range(NUM_SIZE_CLASSES)

    # Classes of entry 0, and of entry 0 and the configured cross-carrier entries
    def named(mask):
        return {k for k in classes if mask >> k & 1}

    def monitored_by(ss):
        return named(ss.class_mask).union(*(named(ss.cells[c].class_mask) for c in range(1, NUM_CELLS)
                                            if ss.cells[c].configured))

    own = sorted(set().union(*(named(ss.class_mask) for _, ss in sets)))
    monitored = sorted(set().union(*(monitored_by(ss) for _, ss in sets)))
    wake_classes = sorted(set().union(*(monitored_by(ss) for _, ss in sets if ss.wake_up)))
    enabled = cfg.enabled_rnti_mask()

    if cfg.list_size not in (1, 2, 4, 8) or cfg.list_size > list_max:
        return 1, 0
    for p, cs in coresets:
        if cs.num_groups == 0 or cs.num_groups > 45:
            return 2, p
    for p, cs in coresets:
        if cs.duration == 0:
            return 3, p
    for p, cs in coresets:
        if not cs.interleaved:
            allowed = (6,)
        elif cs.duration in (1, 2):
            allowed = (2, 6)
        else:
            allowed = (3, 6)
        if cs.bundle_size not in allowed:
            return 4, p
    for p, cs in coresets:
        if cs.interleaved and cs.interleaver_size not in (2, 3, 6):
            return 5, p
    for p, cs in coresets:
        if cs.interleaved and (6 * cs.num_groups * cs.duration) % (cs.bundle_size * cs.interleaver_size):
            return 6, p
    for p, cs in coresets:
        if cs.interleaved and cs.shift_index > 274:
            return 7, p
    for s, ss in sets:
        if ss.coreset > 2 or not cfg.coresets[ss.coreset].enable:
            return 8, s
    for s, ss in sets:
        if any(count > 8 for c in ss.configured_entries() for count in ss.entry(c)[1]):
            return 9, s
    for k in own:
        if not 12 <= cfg.size_classes[k].payload_size <= 140:
            return 10, k
    for s, ss in sets:
        for k in sorted(monitored_by(ss)):
            if not ss.rnti_mask & cfg.size_classes[k].rnti_mask & enabled:
                return 11, s
    flagged = [r for r, entry in enumerate(cfg.rntis) if entry.enable and entry.ps_rnti]
    if len(flagged) > 1:
        return 12, flagged[1]
    for k in monitored:
        cls = cfg.size_classes[k]
        if any(fld.width > 32 or fld.offset + fld.width > cls.payload_size for fld in cls.fields):
            return 13, k
    for k in wake_classes:
        cls = cfg.size_classes[k]
        if cls.dormancy_bits > 5 or cls.wake_position + 1 + cls.dormancy_bits > cls.payload_size:
            return 14, k

    # Cross-carrier scheduling and cores
    for c in range(1, NUM_CELLS):
        if cfg.cells[c].configured and cfg.cells[c].n_ci == 0:
            return 16, c
    for c in range(1, NUM_CELLS):
        if cfg.cells[c].configured and any(cfg.cells[d].configured and cfg.cells[d].n_ci == cfg.cells[c].n_ci
                                           for d in range(1, c)):
            return 17, c
    for s, ss, _ in cross:
        if ss.common:
            return 18, s
    for s, ss, c in cross:
        if not cfg.cells[c].configured:
            return 19, s
    for s, ss, c in cross:
        if any(not 12 <= cfg.size_classes[k].payload_size <= 140 for k in named(ss.cells[c].class_mask)):
            return 20, s
    for k in monitored:
        cls = cfg.size_classes[k]
        if cls.cif_valid and cls.cif_position + 3 > cls.payload_size:
            return 21, k
    if cfg.cores == 0 or cfg.cores > dec_cores:
        return 22, 0
    for s, ss, _ in cross:
        if ss.wake_up:
            return 23, s
    return 0, 0


def wake_config_changed(old, new):
    """True when a commit from old to new changes the wake-up configuration."""
    if old.wake != new.wake:
        return True
    for before, after in zip(old.rntis, new.rntis):
        if before.ps_rnti != after.ps_rnti:
            return True
        if (before.ps_rnti or after.ps_rnti) and before.value != after.value:
            return True
    for before, after in zip(old.search_spaces, new.search_spaces):
        if (before.wake_up or after.wake_up) and before != after:
            return True
    return False


def cif_mismatch(cfg, cell_mask, cif):
    """True when a carrier indicator matches the n_CI of no entry of the cell mask."""
    return all(cfg.n_ci(c) != cif for c in range(NUM_CELLS) if cell_mask >> c & 1)


def field_value(payload, offset, width):
    value = 0
    for i in range(offset, offset + width):
        value = value << 1 | int(payload[i])
    return value


class Block:
    """Transaction-level model of plw_top; see the module docstring."""

    def __init__(self, queue_depth=OCC_QUEUE_DEPTH, list_max=LIST_MAX, dec_cores=DEC_CORES):
        if list_max not in (1, 2, 4, 8):
            raise ValueError(f"largest list size {list_max} is not 1, 2, 4 or 8")
        if not 1 <= queue_depth <= 15:
            raise ValueError(f"queue depth {queue_depth} does not fit QUEUE_STATUS.LEVEL")
        if dec_cores not in (1, 2):
            raise ValueError(f"decoder cores {dec_cores} is not 1 or 2")
        self.queue_depth = queue_depth
        self.list_max = list_max
        self.dec_cores = dec_cores
        self.llr_buffer = fetch.new_buffer()
        self.reset()

    # State
    def reset(self):
        """Return every register, queue, table, history and pointer to reset."""
        self.shadow = {address: 0 for address in SHADOW_MASKS}
        self.active = Config.from_registers(self.shadow)
        self.pending = None
        self.epoch = 0
        self.first_tag = 0
        self.first_tag_valid = False
        self.int_status = 0
        self.int_enable = 0
        self.cfg_error = (0, 0)
        self.release_tag = 0
        self.release_count = 0
        self.cmd0 = 0
        self.cmd1 = 0
        self.ring_base = 0
        self.ring_size = 0
        self.ring_rd_ptr = 0
        self.ring_records = 0
        self.force_clock = False
        self.holdoff = 0
        self.counters = {REG_CNT_OCCASIONS: 0, REG_CNT_TRIALS: 0, REG_CNT_HITS: 0, REG_CNT_DECISIONS: 0}
        self.axi_known = True
        self.axi_halted = False
        self.axi_index = 0
        self.axi_index_known = True
        self.summaries_held = []
        self.occ_done_known = True
        self.queue = []
        self.history = []
        self.window = _Window()
        self.records = []
        self.decisions = []
        self.releases = []
        self.trials = []
        self.mismatches = []

    def shadow_config(self):
        return Config.from_registers(self.shadow)

    def irq(self):
        return (self.int_status & self.int_enable) != 0

    def ring_address(self, index):
        """Byte address of the slot of record index (counted since the last ring reset)."""
        return (self.ring_base + RECORD_BYTES * (index % (1 << self.ring_size))) & 0xFFFFFFFF

    # APB
    @staticmethod
    def _merge(old, data, strb, mask):
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        return ((old & ~byte_mask) | (data & byte_mask)) & mask

    @staticmethod
    def _mapped(address):
        return (address in _CONTROL_MASKS or address in _READ_ONLY or address in _WRITE_ONLY
                or address == REG_INT_STATUS or address in SHADOW_MASKS)

    def apb_write(self, address, data, strb=0xF, dut_pslverr=None, flush_in_queue=None, abort_completed=None,
                  abort_window=None):
        """One APB write; returns ApbResult with the expected PSLVERR."""
        address &= 0xFFF
        data &= 0xFFFFFFFF
        if not self._mapped(address) or address in _READ_ONLY:
            return ApbResult(True)
        if address in SHADOW_MASKS:
            self.shadow[address] = self._merge(self.shadow[address], data, strb, SHADOW_MASKS[address])
            return ApbResult(False)
        if address == REG_INT_STATUS:
            cleared = self._merge(0, data, strb, INT_MASK)
            self.int_status &= ~cleared
            # A held summary may have passed the pointer before this clear or after it
            if cleared >> INT_OCC_DONE & 1 and self.summaries_held and not self._writer_halted():
                self.occ_done_known = False
            return ApbResult(False)
        if address == REG_INT_ENABLE:
            self.int_enable = self._merge(self.int_enable, data, strb, INT_MASK)
            return ApbResult(False)
        if address == REG_CMD0:
            self.cmd0 = self._merge(self.cmd0, data, strb, _CONTROL_MASKS[REG_CMD0])
            return ApbResult(False)
        if address == REG_CMD1:
            self.cmd1 = self._merge(self.cmd1, data, strb, _CONTROL_MASKS[REG_CMD1])
            return ApbResult(False)
        if address == REG_CLK_CTRL:
            word = self._merge(self._clk_ctrl(), data, strb, _CONTROL_MASKS[REG_CLK_CTRL])
            self.force_clock = bool(CLK_CTRL_FORCE_CLOCK.take(word))
            self.holdoff = CLK_CTRL_HOLDOFF.take(word)
            return ApbResult(False)
        if address == REG_RING_RD_PTR:
            self.ring_rd_ptr = self._merge(self.ring_rd_ptr, data, strb, 0xFFFF)
            return ApbResult(False)
        if address in (REG_RING_BASE, REG_RING_SIZE):
            busy = bool(self.queue) or self._records_unwritten()
            busy = self._observe(busy, dut_pslverr, uncertain=bool(self.queue), what="ring write")
            if busy:
                return ApbResult(True)
            if address == REG_RING_BASE:
                self.ring_base = self._merge(self.ring_base, data, strb, _CONTROL_MASKS[REG_RING_BASE])
            else:
                self.ring_size = self._merge(self.ring_size, data, strb, 0xF)
            self.ring_rd_ptr = 0
            self.ring_records = 0
            return ApbResult(False)
        value = self._merge(0, data, strb, 0xFFFFFFFF)
        if address == REG_CMD_PUSH:
            if not value & 1:
                return ApbResult(False)
            return ApbResult(self._push(dut_pslverr))
        return ApbResult(self._control(value, dut_pslverr, flush_in_queue, abort_completed, abort_window))

    def apb_read(self, address):
        """One APB read; returns ApbResult(pslverr, data, mask of predicted bits)."""
        address &= 0xFFF
        result = self._read(address)
        if self.queue and address in _PROGRESS:
            result.mask &= _PROGRESS[address]
        return result

    def _read(self, address):
        if not self._mapped(address):
            return ApbResult(True, 0, 0xFFFFFFFF)
        if address in SHADOW_MASKS:
            return ApbResult(False, self.shadow[address])
        if address in _WRITE_ONLY:
            return ApbResult(False, 0)
        if address == REG_ID:
            return ApbResult(False, BLOCK_ID)
        if address == REG_STATUS:
            value = (int(self.pending is not None) | int(self.first_tag_valid) << 1 | (self.epoch & 0xFF) << 8
                     | (self.first_tag & 0xFF) << 16)
            return ApbResult(False, value)
        if address == REG_INT_STATUS:
            predicted = INT_PREDICTED
            if not self._occ_done_predicted():
                predicted &= ~(1 << INT_OCC_DONE)
            return ApbResult(False, self.int_status, predicted)
        if address == REG_INT_ENABLE:
            return ApbResult(False, self.int_enable)
        if address == REG_CFG_ERROR:
            code, index = self.cfg_error
            return ApbResult(False, CFG_ERROR_CODE.place(code) | CFG_ERROR_INDEX.place(index))
        if address == REG_LLR_RELEASE:
            return ApbResult(False, (self.release_tag & 0xFF) | (self.release_count & 0xFF) << 8)
        if address == REG_QUEUE_STATUS:
            return ApbResult(False, len(self.queue) & 0xF)
        if address == REG_CMD0:
            return ApbResult(False, self.cmd0)
        if address == REG_CMD1:
            return ApbResult(False, self.cmd1)
        if address == REG_RING_BASE:
            return ApbResult(False, self.ring_base)
        if address == REG_RING_SIZE:
            return ApbResult(False, self.ring_size)
        if address == REG_RING_RD_PTR:
            return ApbResult(False, self.ring_rd_ptr)
        if address == REG_RING_WR_PTR:
            return ApbResult(False, self._write_pointer())
        if address == REG_AXI_ERROR:
            if not self.axi_known:
                return ApbResult(False, 0, 0)
            value = AXI_ERROR_HALTED.place(self.axi_halted) | AXI_ERROR_INDEX.place(self.axi_index)
            predicted = 0xFFFFFFFF if self.axi_index_known else 0xFFFFFFFF & ~AXI_ERROR_INDEX.mask
            return ApbResult(False, value, predicted)
        if address == REG_CLK_CTRL:
            return ApbResult(False, self._clk_ctrl())
        return ApbResult(False, self.counters[address] & 0xFFFFFFFF)

    def _clk_ctrl(self):
        return CLK_CTRL_FORCE_CLOCK.place(self.force_clock) | CLK_CTRL_HOLDOFF.place(self.holdoff)

    def _write_pointer(self):
        if self._writer_halted():
            return self.axi_index
        slots = 1 << self.ring_size
        unread = (self.ring_records - self.ring_rd_ptr) & 0xFFFF
        if unread > slots:
            return (self.ring_rd_ptr + slots) & 0xFFFF
        return self.ring_records & 0xFFFF

    def _records_unwritten(self):
        return self._write_pointer() != (self.ring_records & 0xFFFF)

    def _observe(self, model_value, dut_value, uncertain, what):
        """Take the design's observed outcome where the model cannot decide."""
        if dut_value is None:
            return model_value
        dut_value = bool(dut_value)
        if dut_value != model_value and not uncertain:
            self.mismatches.append(f"{what}: model {model_value}, design {dut_value}")
        return dut_value if uncertain else model_value

    # Queue
    def _queue_full(self, dut_pslverr, what):
        full = len(self.queue) >= self.queue_depth
        # Full in the model may be free in the design once it has popped
        return self._observe(full, dut_pslverr, uncertain=full, what=what)

    def _push(self, dut_pslverr):
        if self._queue_full(dut_pslverr, "push"):
            self.int_status |= 1 << INT_QUEUE_OVERFLOW
            return True
        command = Command.from_registers(self.cmd0, self.cmd1)
        self.queue.append(_Entry(marker=False, command=command, buffer=np.array(self.llr_buffer, dtype=np.int8)))
        return False

    def _control(self, value, dut_pslverr, flush_in_queue, abort_completed, abort_window):
        pslverr = False
        if value & CTRL_FLUSH:
            self.flush(flush_in_queue)
        if value & CTRL_COMMIT:
            pslverr = self._commit(dut_pslverr)
        if value & CTRL_ABORT:
            self.abort((value >> 8) & 0xFF, abort_completed, abort_window)
        if value & CTRL_AXI_ERROR_CLEAR:
            self.axi_clear()
        return pslverr

    # AXI error state, as far as the testbench reports it
    def axi_error_injected(self):
        """An error response is due on a burst the model cannot place in time."""
        self.axi_known = False

    def axi_error_seen(self, index):
        """The writer was seen halted on the slot with pointer value index."""
        self.axi_known = True
        self.axi_halted = True
        self.axi_index = AXI_ERROR_INDEX.take(AXI_ERROR_INDEX.place(index))
        self.axi_index_known = True

        # Summaries in slots before the failed one have passed the pointer
        passed = [p for p in self.summaries_held if 0 < (self.axi_index - p) & 0xFFFF < 0x8000]
        self.summaries_held = [p for p in self.summaries_held if p not in passed]
        if passed:
            self.int_status |= 1 << INT_OCC_DONE
        else:
            self.occ_done_known = True

    def axi_clear(self):
        if self.axi_known and self.axi_halted:
            self.axi_halted = False
            self.axi_index_known = False
            self.written()

    def written(self):
        """The pointer has passed every record made so far (the testbench has read them)."""
        if self.summaries_held:
            self.int_status |= 1 << INT_OCC_DONE
            self.occ_done_known = True
        self.summaries_held = []

    def _writer_halted(self):
        return self.axi_known and self.axi_halted

    def _occ_done_predicted(self):
        return self.occ_done_known and (not self.summaries_held or self._writer_halted())

    def flush(self, in_queue=None):
        """Mark the in_queue youngest undrained commands (default all) as flushed."""
        commands = [entry for entry in self.queue if not entry.marker]
        if in_queue is not None:
            commands = commands[len(commands) - in_queue:] if in_queue else []
        for entry in commands:
            entry.flushed = True

    def abort(self, tag, completed, window=None):
        """Abort the oldest undrained, unflushed command with tag.

        completed decodes of the command returned their outcome before the
        abort, and window tells whether the abort came after the place of
        the first wake-up try of the command, where WINDOW is given. The
        oldest command takes the abort even where it has no effect on it (a
        command error, or an earlier abort), and a younger one with the same
        tag runs as if no abort had been written.
        """
        if completed is None:
            return
        for entry in self.queue:
            if not entry.marker and not entry.flushed and entry.command.tag == tag:
                if entry.abort_completed is None:
                    entry.abort_completed = completed
                    entry.abort_window = window
                return

    def _commit(self, dut_pslverr):
        pending = self.pending is not None
        pending = self._observe(pending, dut_pslverr if pending else None, uncertain=pending, what="commit pending")
        if pending:
            self.cfg_error = (CFG_PENDING, 0)
            self.int_status |= 1 << INT_CFG_ERROR
            return True
        if self._queue_full(dut_pslverr, "commit"):
            self.int_status |= 1 << INT_QUEUE_OVERFLOW
            return True
        candidate = self.shadow_config()
        code, index = check_config(candidate, self.list_max, self.dec_cores)
        if code:
            self.cfg_error = (code, index)
            self.int_status |= 1 << INT_CFG_ERROR
            return False
        self.cfg_error = (0, 0)
        self.pending = candidate
        # Compare with the configuration this marker replaces
        before = self.active
        for entry in self.queue:
            if entry.marker:
                before = entry.config
        self.queue.append(_Entry(marker=True, config=candidate,
                                 wake_changed=wake_config_changed(before, candidate)))
        return False

    # Processing
    def drain(self):
        """Run every queued entry to completion, in queue order."""
        while self.queue:
            entry = self.queue.pop(0)
            if entry.marker:
                self.active = entry.config
                if not any(later.marker for later in self.queue):
                    self.pending = None
                self.epoch = (self.epoch + 1) & 0xFF
                self.first_tag_valid = False
                if entry.wake_changed:
                    self.history = []
                continue
            if not self.first_tag_valid:
                self.first_tag = entry.command.tag
                self.first_tag_valid = True
            self._occasion(entry)

    def _release(self, tag):
        self.releases.append(tag)
        self.release_tag = tag
        self.release_count = (self.release_count + 1) & 0xFF
        self.int_status |= 1 << INT_LLR_RELEASE

    def _emit(self, record):
        record.cores = self.active.cores
        self.records.append(record)
        self.ring_records += 1
        if record.kind == "SUMMARY":
            self.counters[REG_CNT_OCCASIONS] += 1
            if self.axi_known and not self.axi_halted:
                self.int_status |= 1 << INT_OCC_DONE
                self.occ_done_known = True
            else:
                self.summaries_held.append((self.ring_records - 1) & 0xFFFF)

    def _decide(self, decision):
        self.decisions.append(decision)
        self.counters[REG_CNT_DECISIONS] += 1
        self.int_status |= 1 << INT_WAKE

    def _default(self, cfg, window_tag):
        self._decide(Decision(bool(cfg.wake.default_wake), 0, False, window_tag, False))

    def _occasion(self, entry):
        cfg = self.active
        cmd = entry.command
        if entry.flushed:
            self._emit(self._summary(cmd, "FLUSHED", 0, 0, [], 0, 0))
            self._release(cmd.tag)
            return

        occasion = cand_mod.generate(cfg, cmd)
        wake_command = bool(cmd.wake_occasion and cfg.wake.enable)
        if wake_command:
            self._open_window(cfg, cmd)
        if occasion.status != cand_mod.STATUS_OK:
            self._release(cmd.tag)
            if wake_command:
                self._close_last(cfg, cmd)
            self._emit(self._summary(cmd, "CMD_ERROR", occasion.error, 0, [], 0, 0))
            return

        run = _Run(self, entry, cfg, occasion)
        run.execute()
        self._release(cmd.tag)
        if wake_command:
            self._close_last(cfg, cmd)
        status = "ABORTED" if run.aborted else "OK"
        self._emit(self._summary(cmd, status, 0, occasion.raw_count, run.dispositions, run.decoded, run.hits))

    def _open_window(self, cfg, cmd):
        window = self.window
        if window.tag is not None and window.tag != cmd.window_tag:
            if not window.decided:
                self._default(cfg, window.tag)
            window.previous_by_hit = window.by_hit
            window.tag = cmd.window_tag
            window.decided = False
            window.by_hit = False
        elif window.tag is None:
            window.tag = cmd.window_tag

    def _close_last(self, cfg, cmd):
        if cmd.window_last and not self.window.decided:
            self._default(cfg, self.window.tag)
            self.window.decided = True
            self.window.by_hit = False

    def _summary(self, cmd, status, error, raw_count, dispositions, decoded, hits):
        words = [0] * 8
        words[0] = (2 | (cmd.tag & 0xFF) << 8 | STATUS_CODES[status] << 16 | (error & 0xF) << 20
                    | (self.epoch & 0xFF) << 24 | (cmd.slot & 0x7F) << 32 | (raw_count & 0x7F) << 40
                    | (decoded & 0x7F) << 48 | (hits & 0x7F) << 56)
        words[1] = ((cmd.window_tag & 0xFF) | int(cmd.wake_occasion) << 8 | int(cmd.window_last) << 9
                    | (cmd.cell_mask & 0xF) << 12)
        for i, code in enumerate(dispositions):
            words[2 + i // 16] |= DISPOSITIONS[code] << (4 * (i % 16))
        return Record("SUMMARY", cmd.tag, words)

    def _dci_record(self, cmd, cfg, cand, outcome, payload, decision):
        cls = cfg.size_classes[cand.size_class]
        words = [0] * 8
        words[0] = (1 | (cmd.tag & 0xFF) << 8 | (cand.raw_idx & 0x7F) << 16 | (cand.ss_idx & 0xF) << 24
                    | (cand.al_log2 & 7) << 28 | (cand.size_class & 0xF) << 32 | (cand.m & 7) << 36
                    | (cand.first_cce & 0xFF) << 40 | (cls.payload_size & 0xFF) << 48
                    | (outcome.rnti_idx & 7) << 56)
        words[1] = ((outcome.rnti_value & 0xFFFF) | (outcome.metric & 0xFFF) << 16 | (self.epoch & 0xFF) << 32
                    | (cmd.slot & 0x7F) << 40 | (cand.ss_mask & 0x3FF) << 48)
        for i, bit in enumerate(payload):
            words[2 + i // 64] |= int(bit) << (i % 64)
        for f, fld in enumerate(cls.fields):
            words[5 + f // 2] |= field_value(payload, fld.offset, fld.width) << (32 * (f % 2))
        if decision is not None:
            words[7] = 1 | int(decision.wake) << 1 | (decision.dormancy & 0x1F) << 2 | (decision.window_tag & 0xFF) << 8
        words[7] |= (cand.cell_mask & 0xF) << 16
        if cls.cif_valid:
            cif = field_value(payload, cls.cif_position, 3)
            words[7] |= 1 << 20 | cif << 21 | int(cif_mismatch(cfg, cand.cell_mask, cif)) << 24
        return Record("DCI", cmd.tag, words)


# Outcomes of recent decodes, shared by every Block and its copies. Callers that explore
# several abort points drain copies of one block, and each copy would repeat the same decodes.
_decode_cache = {}


def _decode(llr, frozen, K, A, L, rntis):
    key = (llr.tobytes(), np.asarray(frozen).tobytes(), K, A, L, tuple(rntis))
    outcome = _decode_cache.get(key)
    if outcome is None:
        outcome = decoder.decode(llr, frozen, K, A, L, rntis)
        if len(_decode_cache) >= DECODE_CACHE_SIZE:
            del _decode_cache[next(iter(_decode_cache))]
        _decode_cache[key] = outcome
    return outcome


class _Run:
    """Trials of one command in trial order, with abort handling."""

    def __init__(self, block, entry, cfg, occasion):
        self.block = block
        self.cmd = entry.command
        self.buffer = entry.buffer
        self.limit = entry.abort_completed
        self.window_point = entry.abort_window
        self.cfg = cfg
        self.occasion = occasion
        self.dispositions = [None] * occasion.raw_count
        self.decoded = 0
        self.hits = 0
        self.aborted = False
        for cand in occasion.candidates:
            if cand.kind != cand_mod.NORMAL:
                self.dispositions[cand.raw_idx] = cand.kind

    def _stop(self):
        if self.limit is not None and self.decoded >= self.limit:
            self.aborted = True
        return self.aborted

    def decode(self, cand):
        cfg = self.cfg
        cls = cfg.size_classes[cand.size_class]
        A = cls.payload_size
        E = 108 * cand.level
        K, N, _ = polar.code_params(A, E)
        c_init = self.occasion.c_init_ue if cand.ue_scrambling else self.occasion.c_init_common
        soft = fetch.read_candidate(self.buffer, cfg, self.cmd, cand.first_cce, cand.al_log2)
        soft = scramble.descramble(soft, c_init)
        llr = polar.rate_recover(soft, K, N, E)
        rntis = [(r, cfg.rntis[r].value) for r in range(len(cfg.rntis)) if cand.rnti_mask >> r & 1]
        outcome = _decode(llr, polar.frozen_mask(K, N, E), K, A, cfg.list_size, rntis)
        self.block.trials.append(Trial(self.cmd.tag, cand.raw_idx, outcome))
        self.block.counters[REG_CNT_TRIALS] += 1
        self.decoded += 1
        self.dispositions[cand.raw_idx] = outcome.result
        payload = None
        if outcome.result == "HIT":
            self.hits += 1
            self.block.counters[REG_CNT_HITS] += 1
            c = np.zeros(K, dtype=int)
            c[polar.interleaver(K)] = outcome.bits
            payload = c[:A]
        return outcome, payload

    def execute(self):
        block = self.block
        decodes = self.occasion.decodes()
        normal = [cand for cand in decodes if not cand.wake]
        wake = [cand for cand in decodes if cand.wake]

        for cand in normal:
            if self._stop():
                break
            outcome, payload = self.decode(cand)
            if payload is not None:
                block._emit(block._dci_record(self.cmd, self.cfg, cand, outcome, payload, None))

        if wake and self.block.window.decided:
            if self._window_given(len(normal)):
                for cand in wake:
                    self.dispositions[cand.raw_idx] = "WINDOW"
        elif wake and not self._stop():
            self._wake(wake)
        for raw_idx, code in enumerate(self.dispositions):
            if code is None:
                self.dispositions[raw_idx] = "ABORTED"
                self.aborted = True
        if self.limit is not None:
            self.aborted = True

    def _window_given(self, normal_count):
        """Whether WINDOW was given before the abort, if there was one"""
        if self.limit is None:
            return True

        # The outcome of the last normal decode returns after the place of the first try
        passed = normal_count > 0 and self.limit >= normal_count
        if self.window_point is None:
            if not passed:
                raise ValueError(f"abort of {self.cmd.tag:#04x} after {self.limit} outcomes of "
                                 f"{normal_count} normal decodes: say whether WINDOW was given")
            return True
        if passed and not self.window_point:
            self.block.mismatches.append(f"abort of {self.cmd.tag:#04x}: WINDOW not given after "
                                         f"{self.limit} of {normal_count} normal outcomes")
            return True
        return self.window_point

    def _wake(self, wake):
        block = self.block
        window = block.window
        cfg = self.cfg
        order = []
        for ss_idx, al_log2, m in block.history:
            for cand in wake:
                if cand not in order and (cand.ss_idx, cand.al_log2, cand.m) == (ss_idx, al_log2, m):
                    order.append(cand)
        order.extend(cand for cand in wake if cand not in order)

        budget = cfg.wake.budget
        limited = budget != 0 and bool(block.history) and window.previous_by_hit
        tries = 0
        for position, cand in enumerate(order):
            if limited and tries >= budget:
                for rest in order[position:]:
                    self.dispositions[rest.raw_idx] = "BUDGET"
                return
            if self._stop():
                return
            outcome, payload = self.decode(cand)
            tries += 1
            if payload is None:
                continue
            if not cfg.rntis[outcome.rnti_idx].ps_rnti:
                block._emit(block._dci_record(self.cmd, cfg, cand, outcome, payload, None))
                continue
            cls = cfg.size_classes[cand.size_class]
            dormancy = 0
            for d in range(cls.dormancy_bits):
                dormancy |= int(payload[cls.wake_position + 1 + d]) << d
            decision = Decision(bool(payload[cls.wake_position]), dormancy, True, window.tag, True)
            block._decide(decision)
            window.decided = True
            window.by_hit = True
            key = (cand.ss_idx, cand.al_log2, cand.m)
            if key in block.history:
                block.history.remove(key)
            block.history.insert(0, key)
            del block.history[HISTORY_DEPTH:]
            block._emit(block._dci_record(self.cmd, cfg, cand, outcome, payload, decision))
            for rest in order[position + 1:]:
                self.dispositions[rest.raw_idx] = "FOUND"
            return
