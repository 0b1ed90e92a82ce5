# Short trials that finish behind a long one leave in issue order

import plw_vectors
from plw_vectors import (CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)
from cross_carrier import pick

C_RNTI = 0x6B01
SET_LONG = 0        # one AL16 candidate of 140 bits, the worst decode
SET_SHORT = 1       # AL1 and AL2 candidates of 12 bits
LIST_SIZE = 8


def config(list_size=LIST_SIZE):
    cfg = Config(numerology=1, list_size=list_size, cell_id=17, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    cfg.search_spaces[SET_LONG] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                                 class_mask=1 << 0, rnti_mask=0b1,
                                                 num_candidates=[0, 0, 0, 0, 1])
    cfg.search_spaces[SET_SHORT] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                                  class_mask=1 << 1, rnti_mask=0b1,
                                                  num_candidates=[2, 2, 0, 0, 0])
    cfg.size_classes[0].payload_size, cfg.size_classes[0].rnti_mask = 140, 0b1
    cfg.size_classes[1].payload_size, cfg.size_classes[1].rnti_mask = 12, 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def occasion(sc, cfg, tag, slot, mask, wanted):
    """Push a command in the first slot from slot on whose candidates take every send apart."""
    for tried in range(slot, slot + 20):
        cmd = Command(tag=tag, slot=tried % 20, coreset=0, search_space_mask=mask,
                      llr_base=(tag % 2) * 400)
        try:
            sends = pick(sc, cfg, cmd, wanted)
        except ValueError:
            continue
        sc.push(cmd, sc.image(cfg, cmd, sends))
        return
    raise ValueError(f"no slot places the sends of {tag:#x} apart")


def build():
    # Decode at the build's largest list size where it is below 8, so that the case also runs on
    # the two-path netlist of the gate-level test
    sc = Scenario("cores_order", seed=1201)
    cfg = config(min(LIST_SIZE, plw_vectors.BUILD_LIST_MAX))
    sc.start_committed(cfg)

    sc.say("each command decodes the worst trial, then four short ones")
    for tag in range(0x10, 0x16):
        wanted = [(C_RNTI, dict(ss=SET_LONG)), (C_RNTI, dict(ss=SET_SHORT, al=1)),
                  (C_RNTI, dict(ss=SET_SHORT, al=2))]
        occasion(sc, cfg, tag, tag % 20, 1 << SET_LONG | 1 << SET_SHORT,
                 wanted[:1 + tag % 3])
    sc.sync()
    sc.read(CNT_TRIALS)

    sc.say("a worst trial alone, then a command of short trials behind it")
    for tag in range(0x20, 0x26, 2):
        occasion(sc, cfg, tag, 3, 1 << SET_LONG, [(C_RNTI, dict(ss=SET_LONG))])
        occasion(sc, cfg, tag + 1, 4, 1 << SET_SHORT,
                 [(C_RNTI, dict(ss=SET_SHORT, al=1)), (C_RNTI, dict(ss=SET_SHORT, al=2))])
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
