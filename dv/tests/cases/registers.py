# Registers, PSLVERR, interrupts and configuration checks

from plw_vectors import (AXI_ERROR, CTRL_COMMIT, C_RNTI, CFG_ERROR, CLK_CTRL, CMD0, CMD1, CMD_PUSH,
                         CNT_DECISIONS, CNT_HITS, CNT_OCCASIONS, CNT_TRIALS, CTRL, GLOBAL,
                         ID, INT_CFG_ERROR, INT_ENABLE, INT_LLR_RELEASE, INT_OCC_DONE,
                         INT_RING_FULL, INT_STATUS, LLR_RELEASE, QUEUE_STATUS, RING_BASE,
                         RING_RD_PTR, RING_SIZE, RING_WR_PTR, STATUS, STATUS_CMD_ERROR,
                         WAKE_CTRL, Config, CoresetCfg, FieldCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, cell_reg, class_cfg, class_cif, cs_cfg, rnti_reg, ss_cfg,
                         ss_cell_cfg, ss_cell_counts, ss_classes, summary_words)
from plw_model.block import check_config

BLOCK_ID = 0x504C5701
CMD_ERR_CORESET_DISABLED = 1
CFG_ERR_PENDING_MASK = 0x1F

# Implemented bits of every register software can write
WRITABLE = {INT_ENABLE: 0x7F, CMD0: 0xFF337FFF, CMD1: 0xF3FF03FF, RING_BASE: 0xFFFFFFC0,
            RING_SIZE: 0xF, RING_RD_PTR: 0xFFFF, CLK_CTRL: 0xFF01, GLOBAL: 0x33FF00F3,
            C_RNTI: 0xFFFF, WAKE_CTRL: 0x1F1}
for c in range(1, 4):
    WRITABLE[cell_reg(c)] = 0x80000007
for p in range(3):
    WRITABLE.update({cs_cfg(p): 0x8077133F, cs_cfg(p) + 4: 0x1FF, cs_cfg(p) + 8: 0x8000FFFF})
for s in range(10):
    WRITABLE.update({ss_cfg(s): 0x80FF0033, ss_cfg(s) + 4: 0xFFFFF, ss_classes(s): 0xFFFF})
    for c in range(1, 4):
        WRITABLE.update({ss_cell_cfg(s, c): 0x8000FFFF, ss_cell_counts(s, c): 0xFFFFF})
for c in range(16):
    WRITABLE[class_cfg(c)] = 0x07FFFFFF
    for f in range(4):
        WRITABLE[class_cfg(c) + 4 + 4 * f] = 0x3FFF
    WRITABLE[class_cif(c)] = 0x800000FF
for r in range(8):
    WRITABLE[rnti_reg(r)] = 0x3FFFF

READ_ONLY = [ID, STATUS, CFG_ERROR, LLR_RELEASE, QUEUE_STATUS, RING_WR_PTR, AXI_ERROR,
             CNT_OCCASIONS, CNT_TRIALS, CNT_HITS, CNT_DECISIONS]
WRITE_ONLY = [CTRL, CMD_PUSH]
UNMAPPED = [0x002, 0x028, 0x030, 0x03C, 0x058, 0x05C, 0x070, 0x0FC, 0x10C, 0x110, 0x120,
            0x13C, 0x14C, 0x170, 0x20C, 0x2A0, 0x300, 0x314, 0x37C, 0x3A0, 0x418, 0x41C,
            0x5FC, 0x600, 0x724, 0x740, 0x800, 0xFFC]


def base_config():
    cfg = Config(numerology=1, list_size=1, cell_id=17, c_rnti=0x4321)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=4, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1,
                                          rnti_mask=0b1, num_candidates=[0, 0, 2, 1, 0])
    cfg.size_classes[0].payload_size = 40
    cfg.size_classes[0].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=0x1234)
    return cfg


def interleaved(groups, duration, bundle, size, shift=0):
    return CoresetCfg(enable=True, num_groups=groups, duration=duration, interleaved=True,
                      bundle_size=bundle, interleaver_size=size, shift_index=shift)


def variants():
    """(name, change, code, index or None when the index is not checked)."""
    yield "list size 3", lambda c: setattr(c, "list_size", 3), 1, 0
    yield "list size 0", lambda c: setattr(c, "list_size", 0), 1, 0
    yield "list size 5", lambda c: setattr(c, "list_size", 5), 1, 0
    yield "empty CORESET 1", lambda c: c.coresets.__setitem__(
        1, CoresetCfg(enable=True, num_groups=0, duration=1, bundle_size=6)), 2, 1
    yield "46 groups on CORESET 2", lambda c: c.coresets.__setitem__(
        2, CoresetCfg(enable=True, num_groups=46, duration=1, bundle_size=6)), 2, 2
    yield "duration 0", lambda c: setattr(c.coresets[0], "duration", 0), 3, 0
    yield "bundle 2 non-interleaved", lambda c: setattr(c.coresets[0], "bundle_size", 2), 4, 0
    yield "bundle 2 at duration 3", lambda c: c.coresets.__setitem__(
        1, interleaved(4, 3, 2, 2)), 4, 1
    yield "bundle 3 at duration 1", lambda c: c.coresets.__setitem__(
        1, interleaved(4, 1, 3, 2)), 4, 1
    yield "interleaver size 4", lambda c: c.coresets.__setitem__(
        1, interleaved(4, 2, 2, 4)), 5, 1
    yield "interleaver C not integer", lambda c: c.coresets.__setitem__(
        1, interleaved(1, 1, 6, 2)), 6, 1
    yield "shift index 275", lambda c: c.coresets.__setitem__(
        1, interleaved(4, 2, 6, 2, 275)), 7, 1
    yield "set on CORESET 3", lambda c: c.search_spaces.__setitem__(
        3, SearchSpaceCfg(enable=True, coreset=3, class_mask=1, rnti_mask=1,
                          num_candidates=[1, 0, 0, 0, 0])), 8, 3
    yield "set on disabled CORESET", lambda c: c.search_spaces.__setitem__(
        4, SearchSpaceCfg(enable=True, coreset=2, class_mask=1, rnti_mask=1,
                          num_candidates=[1, 0, 0, 0, 0])), 8, 4
    yield "nine candidates", lambda c: c.search_spaces[0].num_candidates.__setitem__(0, 9), 9, 0
    yield "payload 11", lambda c: setattr(c.size_classes[0], "payload_size", 11), 10, 0
    yield "payload 141", lambda c: setattr(c.size_classes[0], "payload_size", 141), 10, 0
    yield "no shared RNTI", lambda c: setattr(c.search_spaces[0], "rnti_mask", 0b10), 11, 0
    yield "shared RNTI disabled", lambda c: (setattr(c.search_spaces[0], "rnti_mask", 0b11),
                                             setattr(c.size_classes[0], "rnti_mask", 0b10)), 11, 0
    yield "two PS-RNTIs", lambda c: (c.rntis.__setitem__(3, RntiCfg(True, True, 0x11)),
                                     c.rntis.__setitem__(5, RntiCfg(True, True, 0x22))), 12, 5
    yield "field width 33", lambda c: c.size_classes[0].fields.__setitem__(
        0, FieldCfg(0, 33)), 13, 0
    yield "field past payload", lambda c: c.size_classes[0].fields.__setitem__(
        2, FieldCfg(30, 11)), 13, 0
    yield "six dormancy bits", lambda c: (setattr(c.search_spaces[0], "wake_up", True),
                                          setattr(c.size_classes[0], "dormancy_bits", 6)), 14, 0
    yield "wake position past payload", lambda c: (
        setattr(c.search_spaces[0], "wake_up", True),
        setattr(c.size_classes[0], "wake_position", 35),
        setattr(c.size_classes[0], "dormancy_bits", 5)), 14, 0
    yield "list size and payload both bad", lambda c: (
        setattr(c, "list_size", 3), setattr(c.size_classes[0], "payload_size", 11)), 1, 0


def passing_variants():
    yield "shift index 274", lambda c: c.coresets.__setitem__(1, interleaved(4, 2, 6, 2, 274))
    yield "field ending on the payload", lambda c: c.size_classes[0].fields.__setitem__(
        2, FieldCfg(30, 10))
    yield "wake bits ending on the payload", lambda c: (
        setattr(c.search_spaces[0], "wake_up", True),
        setattr(c.size_classes[0], "wake_position", 34),
        setattr(c.size_classes[0], "dormancy_bits", 5))
    yield "4 groups at duration 3, bundle 3, interleaver 6", lambda c: c.coresets.__setitem__(
        1, interleaved(4, 3, 3, 6, 5))
    yield "shift index 300 on a non-interleaved CORESET", lambda c: c.coresets.__setitem__(
        1, CoresetCfg(enable=True, num_groups=4, duration=2, bundle_size=6, shift_index=300))
    yield "disabled CORESET with bad fields", lambda c: c.coresets.__setitem__(
        2, CoresetCfg(enable=False, num_groups=0, duration=0, bundle_size=1))
    yield "set with RNTI entries 0 and 3", lambda c: setattr(c.search_spaces[0], "rnti_mask", 0b1001)
    yield "set with RNTI entries 0 to 3", lambda c: setattr(c.search_spaces[0], "rnti_mask", 0b1111)


def build():
    # Write GLOBAL as the case gives it, at any core count
    sc = Scenario("registers", seed=11, cores=False)

    # First access lands in the first cycle after reset
    sc.read(ID, BLOCK_ID, err=0)
    sc.first_access()
    sc.say("reset values")
    for addr in [ID] + READ_ONLY[1:] + WRITE_ONLY + [INT_STATUS] + sorted(WRITABLE):
        sc.read(addr, BLOCK_ID if addr == ID else 0, err=0)

    sc.say("read-back of every writable register")
    for addr, mask in sorted(WRITABLE.items()):
        sc.write(addr, 0xFFFFFFFF, err=0)
        sc.read(addr, mask, err=0)
        sc.write(addr, 0xA5A55A5A, err=0)
        sc.read(addr, 0xA5A55A5A & mask, err=0)
        sc.write(addr, 0, err=0)
        sc.read(addr, 0, err=0)
    sc.irq(0)

    sc.say("byte strobes")
    sc.write(GLOBAL, 0xFFFFFFFF, strb=0x1, err=0)
    sc.read(GLOBAL, 0x000000F3, err=0)
    sc.write(GLOBAL, 0xAAAAAAAA, strb=0x4, err=0)
    sc.read(GLOBAL, 0x00AA00F3, err=0)
    sc.write(GLOBAL, 0x55555555, strb=0x8, err=0)
    sc.read(GLOBAL, 0x11AA00F3, err=0)
    sc.write(GLOBAL, 0x00000000, strb=0x6, err=0)
    sc.read(GLOBAL, 0x110000F3, err=0)
    sc.write(GLOBAL, 0, err=0)
    sc.write(RING_BASE, 0xFFFFFFFF, strb=0x2, err=0)
    sc.read(RING_BASE, 0x0000FF00, err=0)
    sc.write(RING_BASE, 0xFFFFFFFF, strb=0x1, err=0)
    sc.read(RING_BASE, 0x0000FFC0, err=0)
    sc.write(RING_BASE, 0, err=0)
    sc.write(CMD0, 0x12345678, strb=0x9, err=0)
    sc.read(CMD0, 0x12000078, err=0)
    sc.write(CMD0, 0, strb=0x0, err=0)
    sc.read(CMD0, 0x12000078, err=0)
    sc.write(CMD0, 0, err=0)

    sc.say("PSLVERR on unmapped addresses and read-only registers")
    sc.write(CMD1, 0x00150155, err=0)
    for addr in UNMAPPED:
        sc.write(addr, 0xFFFFFFFF, err=1)
        sc.read(addr, 0, err=1)
    sc.read(CMD1, 0x00150155, err=0)
    sc.write(CMD1, 0, err=0)
    for addr in READ_ONLY:
        sc.write(addr, 0xFFFFFFFF, err=1)
        sc.read(addr, BLOCK_ID if addr == ID else 0, err=0)
    for addr in WRITE_ONLY:
        sc.read(addr, 0, err=0)
    sc.read(QUEUE_STATUS, 0, err=0)
    sc.read(INT_STATUS, 0, err=0)

    sc.say("configuration checks")
    base = base_config()
    sc.write(INT_ENABLE, INT_CFG_ERROR, err=0)
    sc.configure(base)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0, err=0)
    sc.read(STATUS, 0x0100, mask=0xFF01, err=0)
    sc.read(INT_STATUS, 0, mask=INT_CFG_ERROR, err=0)
    epoch = 1
    for name, change, code, index in variants():
        sc.say(f"check {code}: {name}")
        bad = base.copy()
        change(bad)
        sc.configure(bad, commit=False, previous=base)
        sc.commit(err=0)
        if index is None:
            sc.read(CFG_ERROR, code, mask=CFG_ERR_PENDING_MASK, err=0)
        else:
            sc.read(CFG_ERROR, code | index << 8, mask=0xF1F, err=0)
        sc.read(STATUS, epoch << 8, mask=0xFF01, err=0)
        sc.irq(1)
        sc.read(INT_STATUS, INT_CFG_ERROR, mask=INT_CFG_ERROR, err=0)
        sc.write(INT_STATUS, INT_CFG_ERROR, err=0)
        sc.read(INT_STATUS, 0, mask=INT_CFG_ERROR, err=0)
        sc.irq(0)
        sc.configure(base, commit=False, previous=bad)
    sc.say("unstrobed CTRL bytes are written as zero")
    sc.write(CTRL, CTRL_COMMIT, strb=0x2, err=0)
    sc.read(STATUS, epoch << 8, mask=0xFF01, err=0)
    for name, change in passing_variants():
        sc.say(f"passing commit: {name}")
        good = base.copy()
        change(good)
        assert check_config(good) == (0, 0), f"the model refuses {name}"
        sc.configure(good, commit=False, previous=base)
        sc.commit(err=0)
        sc.wait_commit()
        epoch += 1
        sc.read(CFG_ERROR, 0, err=0)
        sc.read(STATUS, epoch << 8, mask=0xFF01, err=0)
        sc.read(INT_STATUS, 0, mask=INT_CFG_ERROR, err=0)
        sc.configure(base, commit=False, previous=good)

    sc.say("reset, then a push in the first cycle after it")
    sc.reset(cycles=3)
    sc.ring(False)
    sc.write(CMD_PUSH, 1, err=0)
    sc.first_access()
    sc.drain()
    sc.poll(INT_STATUS, INT_OCC_DONE | INT_LLR_RELEASE, cycles=20000)
    sc.read(STATUS, 0, mask=0xFF01, err=0)
    sc.read(LLR_RELEASE, 0x0100, err=0)
    sc.read(CNT_OCCASIONS, 1, err=0)
    sc.read(CNT_TRIALS, 0, err=0)
    sc.read(RING_WR_PTR, 1, err=0)
    sc.read(QUEUE_STATUS, 0, err=0)
    sc.read(CFG_ERROR, 0, err=0)
    sc.read(GLOBAL, 0, err=0)
    summary = summary_words(0, status=STATUS_CMD_ERROR, error=CMD_ERR_CORESET_DISABLED,
                            cell_mask=0)
    sc.check_outputs([summary], [0])

    sc.say("INT_STATUS write-one-to-clear and irq_o")
    sc.irq(0)
    sc.write(INT_ENABLE, INT_OCC_DONE, err=0)
    sc.irq(1)
    sc.write(INT_STATUS, 0, err=0)
    sc.read(INT_STATUS, INT_OCC_DONE | INT_LLR_RELEASE, err=0)
    sc.write(INT_STATUS, INT_OCC_DONE, err=0)
    sc.read(INT_STATUS, INT_LLR_RELEASE, err=0)
    sc.irq(0)
    sc.write(INT_ENABLE, 0x7F, err=0)
    sc.irq(1)
    sc.write(INT_STATUS, INT_LLR_RELEASE, strb=0x2, err=0)
    sc.read(INT_STATUS, INT_LLR_RELEASE, err=0)
    sc.write(INT_STATUS, 0xFFFFFFFF, err=0)
    sc.read(INT_STATUS, 0, err=0)
    sc.irq(0)

    sc.say("ring base and size refused while the writer is busy")
    sc.write(CMD_PUSH, 1, err=0)
    sc.poll(INT_STATUS, INT_RING_FULL | INT_LLR_RELEASE, cycles=20000)
    sc.irq(1)
    sc.write(RING_BASE, 0x1000, err=1)
    sc.write(RING_SIZE, 3, err=1)
    sc.read(RING_BASE, 0, err=0)
    sc.read(RING_SIZE, 0, err=0)
    sc.read(RING_WR_PTR, 1, progress=True)
    sc.ring(True)
    sc.poller(True)
    sc.sync()
    sc.check_outputs([summary, summary], [0, 0])
    sc.poller(False)
    sc.read(RING_WR_PTR, 2, err=0)
    sc.read(RING_RD_PTR, 2, err=0)
    sc.read(CNT_OCCASIONS, 2, err=0)
    sc.write(RING_BASE, 0x1000, err=0)
    sc.write(RING_SIZE, 3, err=0)
    sc.read(RING_WR_PTR, 0, err=0)
    sc.read(RING_RD_PTR, 0, err=0)
    sc.write(INT_STATUS, 0x7F, err=0)
    sc.irq(0)
    return sc
