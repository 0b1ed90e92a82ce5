# Index of the failing entry, and the order of the configuration checks

from plw_vectors import (CFG_ERROR, INT_ENABLE, Command, Config, CoresetCfg, FieldCfg, RntiCfg,
                         Scenario, SearchSpaceCfg, candidates)
from plw_model.block import check_config

C_RNTI = 0x5E5E
SI_RNTI = 0xFFFF
PS_RNTI = 0x0A5A


def base_config():
    """Three CORESETs and six sets, with set and class indices that differ."""
    cfg = Config(numerology=2, list_size=2, cell_id=611, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=12, duration=1, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=2, interleaved=True,
                                 bundle_size=2, interleaver_size=3, shift_index=7)
    cfg.coresets[2] = CoresetCfg(enable=True, num_groups=4, duration=3, bundle_size=6)
    sets = cfg.search_spaces
    sets[1] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0001,
                             rnti_mask=0b0010, num_candidates=[0, 2, 1, 0, 0])
    sets[4] = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=0b0100,
                             rnti_mask=0b0001, num_candidates=[0, 2, 1, 1, 0])
    sets[5] = SearchSpaceCfg(enable=True, coreset=2, common=False, class_mask=0b1000,
                             rnti_mask=0b0001, num_candidates=[0, 0, 1, 1, 0])
    sets[7] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                             class_mask=0b0010, rnti_mask=0b0100, num_candidates=[0, 0, 1, 0, 0])
    sets[8] = SearchSpaceCfg(enable=False, coreset=1, common=True, class_mask=0b0001,
                             rnti_mask=0b1000, num_candidates=[15, 15, 15, 15, 15])
    classes = cfg.size_classes
    classes[0].payload_size, classes[0].rnti_mask = 31, 0b0010
    classes[1].payload_size, classes[1].rnti_mask = 26, 0b0100
    classes[1].wake_position, classes[1].dormancy_bits = 5, 5
    classes[2].payload_size, classes[2].rnti_mask = 47, 0b0001
    classes[3].payload_size, classes[3].rnti_mask = 88, 0b0001
    classes[3].fields = [FieldCfg(0, 8), FieldCfg(80, 8), FieldCfg(8, 32), FieldCfg(40, 0)]
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    cfg.rntis[3] = RntiCfg(enable=False, ps_rnti=True, value=0x0003)
    return cfg


def failing():
    """(name, change, code, index) with the set, class and entry indices kept apart."""
    def sets(c):
        return c.search_spaces

    def classes(c):
        return c.size_classes

    yield "duration 0 on CORESET 2", lambda c: setattr(c.coresets[2], "duration", 0), 3, 2
    yield "bundle 6 and duration 0 on CORESET 1 and 2", lambda c: (
        setattr(c.coresets[1], "bundle_size", 3), setattr(c.coresets[2], "duration", 0)), 3, 2
    yield "interleaver C and shift on CORESET 1", lambda c: c.coresets.__setitem__(
        1, CoresetCfg(enable=True, num_groups=7, duration=2, interleaved=True, bundle_size=6,
                      interleaver_size=6, shift_index=300)), 6, 1
    yield "set 5 on a disabled CORESET", lambda c: setattr(c.coresets[2], "enable", False), 8, 5
    yield "nine candidates in set 4 and set 5", lambda c: (
        setattr(sets(c)[4], "num_candidates", [0, 9, 1, 1, 0]),
        setattr(sets(c)[5], "num_candidates", [0, 0, 10, 1, 0])), 9, 4
    yield "payload of class 3, monitored by set 5", lambda c: setattr(
        classes(c)[3], "payload_size", 141), 10, 3
    yield "payload of classes 2 and 3", lambda c: (
        setattr(classes(c)[2], "payload_size", 8), setattr(classes(c)[3], "payload_size", 150)
    ), 10, 2
    yield "set 4 shares no RNTI with class 2", lambda c: setattr(
        classes(c)[2], "rnti_mask", 0b0010), 11, 4
    yield "set 5 shares only a disabled RNTI with class 3", lambda c: (
        setattr(sets(c)[5], "rnti_mask", 0b1000), setattr(classes(c)[3], "rnti_mask", 0b1001)
    ), 11, 5
    yield "PS_RNTI on entries 2, 3 (disabled) and 6", lambda c: c.rntis.__setitem__(
        6, RntiCfg(enable=True, ps_rnti=True, value=0x0606)), 12, 6
    yield "field of class 3 past its payload", lambda c: classes(c)[3].fields.__setitem__(
        1, FieldCfg(81, 8)), 13, 3
    yield "field of class 3 wider than 32", lambda c: classes(c)[3].fields.__setitem__(
        2, FieldCfg(8, 33)), 13, 3
    yield "wake bits of class 1 past its payload", lambda c: setattr(
        classes(c)[1], "wake_position", 21), 14, 1
    yield "field of class 2 and payload of class 3", lambda c: (
        classes(c)[2].fields.__setitem__(0, FieldCfg(40, 8)),
        setattr(classes(c)[3], "payload_size", 11)), 10, 3
    yield "field of class 2 and wake bits of class 1", lambda c: (
        classes(c)[2].fields.__setitem__(3, FieldCfg(47, 1)),
        setattr(classes(c)[1], "dormancy_bits", 6)), 13, 2


def passing():
    """Changes outside what the checks look at."""
    yield "class 0 of only the disabled set 8", lambda c: (
        setattr(c.search_spaces[1], "class_mask", 0b0010),
        setattr(c.search_spaces[1], "rnti_mask", 0b0100),
        setattr(c.size_classes[0], "payload_size", 0),
        c.size_classes[0].fields.__setitem__(0, FieldCfg(200, 40)))
    yield "six dormancy bits on a class of no wake-up set", lambda c: setattr(
        c.size_classes[2], "dormancy_bits", 6)
    yield "fields ending on the payload of class 3", lambda c: c.size_classes[3].fields.__setitem__(
        1, FieldCfg(56, 32))


def build():
    sc = Scenario("config_checks", seed=211)
    sc.watchdog(400000)
    sc.start(ring_size=5)
    base = base_config()
    if check_config(base) != (0, 0):
        raise AssertionError(f"the base configuration fails {check_config(base)}")
    sc.configure(base)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)

    sc.commit_refusals(base, failing())

    for name, change in passing():
        sc.say(f"passing commit: {name}")
        good = base.copy()
        change(good)
        if check_config(good) != (0, 0):
            raise AssertionError(f"{name}: model {check_config(good)}")
        sc.configure(good, commit=False, previous=base)
        sc.commit(err=0)
        sc.wait_commit()
        sc.read(CFG_ERROR, 0)
        sc.configure(base, commit=False, previous=good)
    sc.write(INT_ENABLE, 0x7F, err=0)

    sc.say("the last configuration decodes on every CORESET")
    sc.configure(base, previous=good)
    sc.wait_commit()
    for tag, (coreset, mask) in enumerate(((0, 0b010000010), (1, 0b10000), (2, 0b100000))):
        cmd = Command(tag=0x30 + tag, slot=37, coreset=coreset, search_space_mask=mask,
                      llr_base=300 * tag, wake_occasion=True, window_tag=9, window_last=tag == 2)
        wanted = [(SI_RNTI, dict(ss=1, al=2, m=1)), (PS_RNTI, dict(ss=7))] if coreset == 0 else \
            [(C_RNTI, dict(al=4))]
        occasion = candidates.generate(base, cmd)
        sc.say(f"occasion {cmd.tag:#04x}: {occasion.status}, {len(occasion.decodes())} decodes")
        sc.push(cmd, sc.image(base, cmd, sc.pick(base, cmd, wanted)))
    sc.sync()
    return sc
