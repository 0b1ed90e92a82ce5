# Common sets on CORESETs with their own scrambling ID

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x61C3
SI_RNTI = 0xFFFF
P_RNTI = 0xFFFE


def config():
    cfg = Config(numerology=0, list_size=1, cell_id=129, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=10, duration=2, bundle_size=6,
                                 scrambling_id_valid=True, scrambling_id=0xB0C5)
    # The ID of CORESET 1 is the cell ID plus 1024, so an ID cut to the 10 bits of the cell ID
    # would scramble as the cell does
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=6, duration=3, interleaved=True,
                                 bundle_size=6, interleaver_size=3, shift_index=5,
                                 scrambling_id_valid=True, scrambling_id=129 + 1024)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b01,
                                          rnti_mask=0b110, num_candidates=[0, 2, 2, 1, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b10,
                                          rnti_mask=0b001, num_candidates=[2, 2, 1, 0, 0])
    cfg.search_spaces[2] = SearchSpaceCfg(enable=True, coreset=1, common=True, class_mask=0b01,
                                          rnti_mask=0b110, num_candidates=[0, 2, 2, 1, 0])
    cfg.size_classes[0].payload_size = 39
    cfg.size_classes[0].rnti_mask = 0b110
    cfg.size_classes[1].payload_size = 51
    cfg.size_classes[1].rnti_mask = 0b001
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=P_RNTI)
    return cfg


def build():
    sc = Scenario("common_scrambling", seed=48)
    cfg = config()
    sc.start_committed(cfg, watchdog=300000)

    for tag, slot, coreset, mask, base, wanted in (
            (0x61, 2, 0, 0b011, 0, [(SI_RNTI, dict(ss=0, al=4, m=1)),
                                    (C_RNTI, dict(ss=1, al=2)), (P_RNTI, dict(ss=0, al=2))]),
            (0x62, 6, 1, 0b100, 300, [(P_RNTI, dict(ss=2, al=8)), (SI_RNTI, dict(ss=2, al=2))])):
        cmd = Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask, llr_base=base)
        occasion = candidates.generate(cfg, cmd)
        sc.say(f"occasion {tag:#04x}: CORESET {coreset}, c_init {occasion.c_init_common:#x} "
               f"common and {occasion.c_init_ue:#x} UE-specific")
        sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted)))
    sc.sync()
    sc.read(CNT_HITS)
    return sc
