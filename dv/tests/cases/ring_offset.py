# Report ring whose base is not a multiple of its size

from plw_vectors import (CNT_OCCASIONS, RING_WR_PTR, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg)

C_RNTI = 0x1B4D
SI_RNTI = 0xFFFF
RING_SIZE_LOG2 = 3
# Set the five address bits above the record offset, so that a slot offset ORed into the base
# instead of added gives a wrong address for every slot but slot 0
RING_BASE = 0x7FF000 + 0x7C0


def config():
    cfg = Config(numerology=1, list_size=2, cell_id=5, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1,
                                          rnti_mask=0b10, num_candidates=[0, 2, 1, 1, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b1,
                                          rnti_mask=0b01, num_candidates=[2, 1, 1, 0, 0])
    cfg.size_classes[0].payload_size = 33
    cfg.size_classes[0].rnti_mask = 0b11
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def build():
    sc = Scenario("ring_offset", seed=71)
    sc.watchdog(300000)
    sc.say(f"ring of {1 << RING_SIZE_LOG2} slots at {RING_BASE:#x}")
    sc.start(ring_base=RING_BASE, ring_size=RING_SIZE_LOG2)
    cfg = config()
    sc.configure(cfg)
    sc.wait_commit()

    for tag in range(6):
        cmd = Command(tag=0x90 + tag, slot=tag, coreset=0, search_space_mask=0b11,
                      llr_base=(200 * tag) % 800)
        sends = sc.pick(cfg, cmd, [(SI_RNTI, dict(ss=0, al=4)), (C_RNTI, dict(ss=1, al=1))],
                        strict=False)
        sc.push(cmd, sc.image(cfg, cmd, sends))
        sc.sync()
    sc.read(RING_WR_PTR)
    sc.read(CNT_OCCASIONS)
    return sc
