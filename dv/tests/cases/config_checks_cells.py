# Commit checks of the cell table, cross-carrier entries, wake-up sets, carrier indicator and cores

from plw_vectors import (CFG_ERROR, STATUS, Command, Config, CoresetCfg, FieldCfg, RntiCfg,
                         Scenario, SearchSpaceCfg)
from plw_model.block import check_config
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick

C_RNTI = 0x3C5A
SI_RNTI = 0xFFFF


def entry(classes, counts):
    return SsCellCfg(configured=True, class_mask=classes, num_candidates=counts)


def base_config():
    """Cells 1 and 2 configured, and set, class and entry indices that differ."""
    cfg = Config(numerology=1, list_size=2, cell_id=77, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=3)
    cfg.cells[2] = CellCfg(configured=True, n_ci=5)
    cfg.cells[3] = CellCfg(configured=False, n_ci=3)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=2, bundle_size=6)
    sets = cfg.search_spaces
    sets[2] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 1,
                             rnti_mask=0b01, num_candidates=[0, 2, 1, 1, 0])
    sets[2].cells[1] = entry(1 << 5, [0, 1, 1, 1, 0])
    sets[2].cells[2] = entry(1 << 9 | 1 << 10, [0, 0, 2, 1, 0])
    sets[3] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=1 << 0,
                             rnti_mask=0b10, num_candidates=[0, 0, 2, 1, 1])
    sets[6] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 2,
                             rnti_mask=0b01, num_candidates=[0, 1, 1, 0, 0])
    sets[6].cells[1] = entry(1 << 12, [0, 1, 1, 0, 0])

    # A disabled common set whose cross-carrier entry no check may see
    sets[8] = SearchSpaceCfg(enable=False, coreset=0, common=True, class_mask=1 << 0,
                             rnti_mask=0b10, num_candidates=[0, 0, 1, 0, 0])
    sets[8].cells[3] = entry(1 << 15, [9, 0, 0, 0, 0])
    classes = cfg.size_classes
    for k, size in ((0, 41), (1, 60), (2, 44), (5, 60), (9, 72), (10, 33), (12, 90)):
        classes[k].payload_size = size
        classes[k].rnti_mask = 0b10 if k == 0 else 0b01
    classes[5].cif_valid, classes[5].cif_position = True, 0
    classes[9].cif_valid, classes[9].cif_position = True, 69
    classes[12].fields = [FieldCfg(0, 3), FieldCfg(58, 32), FieldCfg(3, 0), FieldCfg(89, 1)]

    # Classes that no enabled set monitors
    classes[14].cif_valid, classes[14].cif_position = True, 200
    classes[14].rnti_mask = 0b01
    classes[15].payload_size, classes[15].rnti_mask = 7, 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def failing():
    """(name, change, code, index)."""
    def sets(c):
        return c.search_spaces

    def classes(c):
        return c.size_classes

    yield "cell 3 configured with n_CI 0", lambda c: c.cells.__setitem__(3, CellCfg(True, 0)), \
        16, 3
    yield "cells 2 and 3 with n_CI 0", lambda c: (
        setattr(c.cells[2], "n_ci", 0), c.cells.__setitem__(3, CellCfg(True, 0))), 16, 2
    yield "cell 3 configured with the n_CI of cell 1", lambda c: setattr(
        c.cells[3], "configured", True), 17, 3
    yield "cell 2 with the n_CI of cell 1", lambda c: setattr(c.cells[2], "n_ci", 3), 17, 2
    yield "cell 3 with the n_CI of cell 2, cell 1 with n_CI 0", lambda c: (
        c.cells.__setitem__(3, CellCfg(True, 5)), setattr(c.cells[1], "n_ci", 0)), 16, 1
    yield "common set 3 with a cross-carrier entry", lambda c: sets(c)[3].cells.__setitem__(
        2, entry(1 << 0, [0, 0, 1, 0, 0])), 18, 3
    yield "set 6 on the unconfigured cell 3", lambda c: sets(c)[6].cells.__setitem__(
        3, entry(1 << 12, [0, 0, 1, 0, 0])), 19, 6
    yield "set 2 on the unconfigured cell 3 and common set 3 with an entry", lambda c: (
        sets(c)[2].cells.__setitem__(3, entry(1 << 1, [0, 1, 0, 0, 0])),
        sets(c)[3].cells.__setitem__(1, entry(1 << 0, [0, 1, 0, 0, 0]))), 18, 3
    yield "cell 2 unconfigured under set 2", lambda c: setattr(c.cells[2], "configured", False), \
        19, 2
    yield "entry of set 6 on class 14, which has no payload size", lambda c: setattr(
        sets(c)[6].cells[1], "class_mask", 1 << 12 | 1 << 14), 20, 6
    yield "entry of set 2 on class 15, payload 7", lambda c: setattr(
        sets(c)[2].cells[2], "class_mask", 1 << 15), 20, 2
    yield "class 12 with payload 150, only a cross-carrier class", lambda c: setattr(
        classes(c)[12], "payload_size", 150), 20, 6
    yield "class 2 with payload 150, a class of entry 0", lambda c: setattr(
        classes(c)[2], "payload_size", 150), 10, 2
    yield "CIF of class 9 one bit past its payload", lambda c: setattr(
        classes(c)[9], "cif_position", 70), 21, 9
    yield "CIF of classes 10 and 5 past their payloads", lambda c: (
        setattr(classes(c)[10], "cif_valid", True), setattr(classes(c)[10], "cif_position", 31),
        setattr(classes(c)[5], "cif_position", 58)), 21, 5
    yield "CIF of class 12 past its payload and no cores", lambda c: (
        setattr(classes(c)[12], "cif_valid", True), setattr(classes(c)[12], "cif_position", 88),
        setattr(c, "cores", 0)), 21, 12
    yield "no cores", lambda c: setattr(c, "cores", 0), 22, 0
    yield "three cores", lambda c: setattr(c, "cores", 3), 22, 0
    yield "list size 3 and no cores", lambda c: (setattr(c, "list_size", 3),
                                                 setattr(c, "cores", 0)), 1, 0
    yield "nine candidates in entry 1 of set 6", lambda c: setattr(
        sets(c)[6].cells[1], "num_candidates", [0, 9, 1, 0, 0]), 9, 6
    yield "class 12 of entry 1 of set 6 shares no RNTI", lambda c: setattr(
        classes(c)[12], "rnti_mask", 0b10), 11, 6
    yield "field of class 12 past its payload", lambda c: classes(c)[12].fields.__setitem__(
        3, FieldCfg(90, 1)), 13, 12
    yield "duplicate n_CI and a common set with an entry", lambda c: (
        setattr(c.cells[2], "n_ci", 3),
        sets(c)[3].cells.__setitem__(1, entry(1 << 0, [0, 1, 0, 0, 0]))), 17, 2
    yield "set 6 made a wake-up set with its entry 1", lambda c: setattr(
        sets(c)[6], "wake_up", True), 23, 6
    yield "wake-up set 6 whose entry 1 names class 12 with six dormancy bits", lambda c: (
        setattr(sets(c)[6], "wake_up", True), setattr(classes(c)[12], "dormancy_bits", 6)), 14, 12
    yield "wake-up set 6 whose entry 1 names class 12 with its wake bit past the payload", \
        lambda c: (setattr(sets(c)[6], "wake_up", True),
                   setattr(classes(c)[12], "wake_position", 90)), 14, 12
    yield "wake-up set 4 with entry 3, cell 3 configured with n_CI 7", lambda c: (
        c.cells.__setitem__(3, CellCfg(True, 7)), sets(c).__setitem__(4, ue_set(True, 3))), 23, 4
    yield "wake-up sets 4 and 6, each with an entry", lambda c: (
        c.cells.__setitem__(3, CellCfg(True, 7)), sets(c).__setitem__(4, ue_set(True, 3)),
        setattr(sets(c)[6], "wake_up", True)), 23, 4
    yield "wake-up set 4 on the unconfigured cell 3", lambda c: sets(c).__setitem__(
        4, ue_set(True, 3)), 19, 4
    yield "common set 3 made a wake-up set with a cross-carrier entry", lambda c: (
        setattr(sets(c)[3], "wake_up", True),
        sets(c)[3].cells.__setitem__(2, entry(1 << 0, [0, 0, 1, 0, 0]))), 18, 3
    yield "wake-up set 6 with its entry and no cores", lambda c: (
        setattr(sets(c)[6], "wake_up", True), setattr(c, "cores", 0)), 22, 0


def passing():
    """Changes outside what the checks look at, and the edges of each check."""
    yield "unconfigured cell 3 with n_CI 0", lambda c: setattr(c.cells[3], "n_ci", 0)
    yield "cell 3 configured with n_CI 7", lambda c: c.cells.__setitem__(3, CellCfg(True, 7))
    yield "unconfigured entry 3 of set 6 on class 14", lambda c: sets_of(c)[6].cells.__setitem__(
        3, SsCellCfg(configured=False, class_mask=1 << 14, num_candidates=[0, 1, 0, 0, 0]))
    yield "CIF in the last three bits of class 10", lambda c: (
        setattr(c.size_classes[10], "cif_valid", True),
        setattr(c.size_classes[10], "cif_position", 30))
    yield "CIF position past the payload with CIF_VALID clear", lambda c: setattr(
        c.size_classes[12], "cif_position", 100)
    yield "class 12 with payload 140", lambda c: setattr(c.size_classes[12], "payload_size", 140)
    yield "UE-specific set 4 with entries 1 and 3, cell 3 configured with n_CI 7", lambda c: (
        c.cells.__setitem__(3, CellCfg(True, 7)), sets_of(c).__setitem__(4, ue_set(False, 1, 3)))
    yield "wake-up set 4 with no cross-carrier entry", lambda c: sets_of(c).__setitem__(
        4, ue_set(True))
    yield "disabled common set 8 made a wake-up set with its entry 3", lambda c: setattr(
        sets_of(c)[8], "wake_up", True)


def sets_of(cfg):
    return cfg.search_spaces


def ue_set(wake_up, *cells):
    """An enabled UE-specific set on class 1 with the given cross-carrier entries."""
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, wake_up=wake_up, class_mask=1 << 1,
                        rnti_mask=0b01, num_candidates=[0, 1, 1, 0, 0])
    for c in cells:
        ss.cells[c] = entry(1 << 1, [0, 1, 0, 0, 0])
    return ss


def build():
    sc = Scenario("config_checks_cells", seed=217)
    sc.watchdog(400000)
    sc.start(ring_size=5)
    base = base_config()
    if check_config(base) != (0, 0):
        raise AssertionError(f"the base configuration fails {check_config(base)}")
    sc.configure(base)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)

    sc.commit_refusals(base, failing())

    last = base
    for name, change in passing():
        sc.say(f"passing commit: {name}")
        good = base.copy()
        change(good)
        if check_config(good) != (0, 0):
            raise AssertionError(f"{name}: model {check_config(good)}")
        sc.configure(good, commit=False, previous=last)
        sc.commit(err=0)
        sc.wait_commit()
        sc.read(CFG_ERROR, 0)
        last = good

    sc.say("the configuration in force decodes on every cell of set 2")
    sc.configure(base, previous=last)
    sc.wait_commit()
    sc.read(STATUS, mask=0xFF03)
    cmd = Command(tag=0x51, slot=13, coreset=0, search_space_mask=1 << 2 | 1 << 3,
                  cell_mask=0b0111, llr_base=100)
    describe(sc, base, cmd)
    wanted = [(C_RNTI, dict(cell=2, cls=9, al=4)), (C_RNTI, dict(cell=2, cls=10, al=4)),
              (C_RNTI, dict(cell=0, cls=1)), (C_RNTI, dict(cell=1, cls=5))]
    sc.push(cmd, sc.image(base, cmd, pick(sc, base, cmd, wanted)))
    sc.sync()
    return sc
