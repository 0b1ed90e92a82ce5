# Worst-case throughput: 32 decodes of 140 bits at aggregation level 16, list size 8

from plw_vectors import Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg

C_RNTI = 0x7E11
SLOT_CYCLES = 46080
DECODES = 32


def build():
    sc = Scenario("throughput", seed=66)
    sc.watchdog(200000)
    cfg = Config(numerology=3, list_size=8, cell_id=1007, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=3, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1111,
                                          rnti_mask=0b1, num_candidates=[0, 0, 0, 0, 8])
    for c in range(4):
        cfg.size_classes[c].payload_size = 140
        cfg.size_classes[c].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    sc.start(ring_size=6)
    sc.configure(cfg)
    sc.wait_commit()

    sc.say(f"{DECODES} decodes, every one a hit, in one occasion")
    cmd = Command(tag=0x77, slot=40, coreset=0, search_space_mask=0b1, llr_base=0)
    sends = sc.pick(cfg, cmd, [(C_RNTI, dict(al=16, m=m, cls=0)) for m in range(8)])
    image = sc.image(cfg, cmd, sends)
    sc.op(f"load {image}")
    sc.model.load(*sc.images[image])
    cmd0, cmd1 = cmd.to_registers()
    sc.write(0x020, cmd0, err=0)
    sc.write(0x024, cmd1, err=0)
    sc.write(0x02C, 1, err=0)
    sc.throughput(DECODES, SLOT_CYCLES)
    sc.sync()
    return sc
