# List sizes 2, 4 and 8, and a configuration change landing mid-occasion

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, FieldCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x3C5A
SI_RNTI = 0xFFFF
NOISY = 0.75


def config(list_size):
    cfg = Config(numerology=1, list_size=list_size, cell_id=211, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=12, duration=2, interleaved=True,
                                 bundle_size=2, interleaver_size=6, shift_index=31)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=5, duration=3, bundle_size=6,
                                 scrambling_id_valid=True, scrambling_id=0x1F00)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b011,
                                          rnti_mask=0b11, num_candidates=[0, 0, 2, 2, 1])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=0b100, rnti_mask=0b01,
                                          num_candidates=[2, 2, 2, 1, 0])
    cfg.search_spaces[2] = SearchSpaceCfg(enable=True, coreset=1, common=False,
                                          class_mask=0b110, rnti_mask=0b01,
                                          num_candidates=[0, 1, 2, 2, 0])
    for c, (size, mask) in enumerate(((12, 0b11), (31, 0b11), (140, 0b01))):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].rnti_mask = mask
        cfg.size_classes[c].fields = [FieldCfg(0, 4), FieldCfg(size - 6, 6), FieldCfg(4, 3),
                                      FieldCfg(0, 0)]
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


WANTED = {
    0: [(SI_RNTI, dict(ss=0, al=8, cls=0)), (C_RNTI, dict(ss=0, al=4, cls=1)),
        (C_RNTI, dict(ss=1, al=2, cls=2))],
    1: [(C_RNTI, dict(ss=2, al=4, cls=2)), (C_RNTI, dict(ss=2, al=2, cls=1))],
}


def occasion(sc, cfg, tag, slot, coreset, base, sigma=None):
    mask = 0b011 if coreset == 0 else 0b100
    cmd = Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask, llr_base=base)
    occ = candidates.generate(cfg, cmd)
    sc.say(f"occasion {tag:#04x}: list size {cfg.list_size}, CORESET {coreset}, "
           f"{len(occ.decodes())} decodes")
    sends = sc.pick(cfg, cmd, WANTED[coreset], strict=False)
    image = sc.image(cfg, cmd, sends) if sigma is None else sc.image(cfg, cmd, sends, sigma)
    sc.push(cmd, image)
    return cmd


def build():
    sc = Scenario("list_sizes", seed=55)
    sc.watchdog(600000)
    sc.start(ring_size=6)
    previous = None
    tag = 0x30
    for list_size in (2, 4, 8):
        cfg = config(list_size)
        sc.say(f"list size {list_size}")
        sc.configure(cfg, previous=previous)
        sc.wait_commit()
        for coreset, base in ((0, 0), (1, 300), (0, 500)):
            occasion(sc, cfg, tag, tag % 20, coreset, base)
            tag += 1
        sc.say("low SNR, where the list matters")
        occasion(sc, cfg, tag, tag % 20, 0, 0, sigma=NOISY)
        tag += 1
        occasion(sc, cfg, tag, tag % 20, 1, 300, sigma=NOISY)
        tag += 1
        sc.sync()
        sc.read(CNT_HITS)
        previous = cfg

    sc.say("configuration change landing mid-occasion")
    first, second = config(8), config(2)
    occasion(sc, first, tag, 3, 0, 0)
    sc.wait_llr(1)
    sc.wait(300)
    sc.configure(second, previous=first)
    occasion(sc, second, tag + 1, 4, 0, 500)
    occasion(sc, second, tag + 2, 5, 1, 300)
    sc.sync()
    return sc
