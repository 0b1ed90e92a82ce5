# A wake-up try in one core while normal trials run in the other

from plw_vectors import (CNT_DECISIONS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg)
from cross_carrier import describe, placed

C_RNTI = 0x1357
PS_RNTI = 0x0ACE
SET_WAKE = 0        # format 2_6, short trials
SET_NORMAL = 1      # short trials, then the worst trial last
WAKE_CLASS = 0
SHORT_CLASS = 1
LONG_CLASS = 2


def config(budget=0):
    cfg = Config(numerology=1, list_size=8, cell_id=444, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.budget = budget
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    cfg.search_spaces[SET_WAKE] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                                 wake_up=True, class_mask=1 << WAKE_CLASS,
                                                 rnti_mask=0b10, num_candidates=[0, 2, 2, 1, 0])
    cfg.search_spaces[SET_NORMAL] = SearchSpaceCfg(
        enable=True, coreset=0, common=False, class_mask=1 << SHORT_CLASS | 1 << LONG_CLASS,
        rnti_mask=0b01, num_candidates=[2, 1, 0, 0, 1])
    classes = cfg.size_classes
    classes[WAKE_CLASS].payload_size, classes[WAKE_CLASS].rnti_mask = 20, 0b10
    classes[WAKE_CLASS].wake_position, classes[WAKE_CLASS].dormancy_bits = 0, 5
    classes[SHORT_CLASS].payload_size, classes[SHORT_CLASS].rnti_mask = 16, 0b01
    classes[LONG_CLASS].payload_size, classes[LONG_CLASS].rnti_mask = 140, 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


# (window, 2_6 DCI placement or None)
WINDOWS = ((1, dict(al=2, m=0)), (2, dict(al=8)), (3, None), (4, dict(al=4, m=1)),
           (5, dict(al=4, m=1)), (6, None))


def build():
    sc = Scenario("cores_wake", seed=1707)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)

    sc.say("each wake-up occasion ends its normal trials with the worst one")
    for tag, (window, placement) in enumerate(WINDOWS, start=0x50):
        wanted = [(C_RNTI, dict(ss=SET_NORMAL, cls=LONG_CLASS)),
                  (C_RNTI, dict(ss=SET_NORMAL, cls=SHORT_CLASS, al=1))]
        if placement:
            wanted.append((PS_RNTI, dict(ss=SET_WAKE, **placement)))
        cmd, sends = placed(sc, cfg, lambda slot: Command(
            tag=tag, slot=slot, coreset=0, search_space_mask=1 << SET_WAKE | 1 << SET_NORMAL,
            llr_base=(tag % 2) * 400, wake_occasion=True, window_tag=window,
            window_last=True), wanted, [(tag + k) % 20 for k in range(20)])
        describe(sc, cfg, cmd)
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_DECISIONS)

    sc.say("with a budget, after a window decided by a hit")
    budget = config(budget=1)
    sc.configure(budget, previous=cfg)
    sc.wait_commit()
    for tag, window in ((0x60, 7), (0x61, 8)):
        wanted = [(C_RNTI, dict(ss=SET_NORMAL, cls=LONG_CLASS)),
                  (PS_RNTI, dict(ss=SET_WAKE, al=4, m=1))]
        cmd, sends = placed(sc, budget, lambda slot: Command(
            tag=tag, slot=slot, coreset=0, search_space_mask=1 << SET_WAKE | 1 << SET_NORMAL,
            llr_base=(tag % 2) * 400, wake_occasion=True, window_tag=window,
            window_last=True), wanted, [(tag + k) % 20 for k in range(20)])
        describe(sc, budget, cmd)
        sc.push(cmd, sc.image(budget, cmd, sends))
    sc.sync()
    sc.read(CNT_DECISIONS)
    return sc
