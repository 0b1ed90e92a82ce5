# UE-specific candidates at a C-RNTI of 0

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x0000


def config():
    cfg = Config(numerology=1, list_size=2, cell_id=311, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=12, duration=2, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=3, interleaved=True,
                                 bundle_size=6, interleaver_size=2, shift_index=17)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b01,
                                          rnti_mask=0b001, num_candidates=[3, 3, 2, 1, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=0b01,
                                          rnti_mask=0b001, num_candidates=[2, 2, 2, 1, 1])
    cfg.size_classes[0].payload_size = 44
    cfg.size_classes[0].rnti_mask = 0b001
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def build():
    sc = Scenario("crnti_zero", seed=52)
    cfg = config()
    sc.start_committed(cfg, watchdog=300000)

    # Place DCIs on candidates past the first, where Y = 0 moves every start CCE
    for tag, slot, coreset, mask, base, wanted in (
            (0x71, 3, 0, 0b01, 0, [(C_RNTI, dict(ss=0, al=1, m=2)), (C_RNTI, dict(ss=0, al=2, m=1)),
                                   (C_RNTI, dict(ss=0, al=4, m=1))]),
            (0x72, 11, 1, 0b10, 200, [(C_RNTI, dict(ss=1, al=2, m=1)),
                                      (C_RNTI, dict(ss=1, al=8, m=0))])):
        cmd = Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask, llr_base=base)
        occasion = candidates.generate(cfg, cmd)
        sc.say(f"occasion {tag:#04x}: CORESET {coreset}, {len(occasion.candidates)} candidates")
        sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted)))
    sc.sync()
    sc.read(CNT_HITS)
    return sc
