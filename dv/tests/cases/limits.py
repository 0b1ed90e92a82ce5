# Candidate limits per occasion and command errors

from plw_vectors import (CFG_ERROR, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x1357
SI_RNTI = 0xFFFF


def split_config():
    """A common set of 10 every slot and two UE sets of 30 on alternate slots."""
    cfg = Config(numerology=1, list_size=1, cell_id=9, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b001,
                                          rnti_mask=0b11, num_candidates=[0, 0, 4, 4, 2])
    for s, c in ((1, 0b010), (2, 0b100)):
        cfg.search_spaces[s] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=c,
                                              rnti_mask=0b01, num_candidates=[8, 8, 8, 4, 2])
    for c, size in enumerate((33, 44, 55)):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].rnti_mask = 0b11
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def common_config(classes=0b1):
    """Ten common sets on one CORESET with the same candidates."""
    cfg = Config(numerology=1, list_size=2, cell_id=9, c_rnti=C_RNTI)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=16, duration=2, interleaved=True,
                                 bundle_size=6, interleaver_size=2, shift_index=5)
    for s in range(10):
        cfg.search_spaces[s] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                              class_mask=classes, rnti_mask=0b10,
                                              num_candidates=[0, 0, 4, 2, 1])
    for c, size in enumerate((31, 62)):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].rnti_mask = 0b10
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def occasion(sc, cfg, tag, slot, coreset, mask, base, wanted=()):
    cmd = Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask, llr_base=base)
    occ = candidates.generate(cfg, cmd)
    sc.say(f"occasion {tag:#04x}: status {occ.status} {occ.error}, {occ.raw_count} raw, "
           f"{len(occ.decodes())} decodes")
    image = sc.image(cfg, cmd, sc.pick(cfg, cmd, list(wanted))) if occ.status == "OK" else None
    sc.push(cmd, image)


def build():
    sc = Scenario("limits", seed=99)
    sc.watchdog(800000)
    sc.start(ring_size=7)
    cfg = split_config()
    sc.say("70 candidates on one CORESET are accepted at commit")
    sc.configure(cfg)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)
    occasion(sc, cfg, 0x01, 2, 0, 0b011, 0, [(SI_RNTI, dict(ss=0, al=16)),
                                             (C_RNTI, dict(ss=1, al=4))])
    occasion(sc, cfg, 0x02, 3, 0, 0b101, 0, [(C_RNTI, dict(ss=2, al=1)),
                                             (SI_RNTI, dict(ss=0, al=8))])
    sc.say("over-limit mask")
    occasion(sc, cfg, 0x03, 4, 0, 0b111, 0)
    sc.sync()

    sc.say("command errors")
    for tag, slot, coreset, mask, base in ((0x10, 1, 2, 0b001, 0), (0x11, 1, 3, 0b001, 0),
                                           (0x12, 20, 0, 0b001, 0), (0x13, 1, 0, 0, 0),
                                           (0x14, 1, 0, 0b1001, 0), (0x15, 1, 0, 0b001, 417),
                                           (0x16, 25, 2, 0, 900)):
        occasion(sc, cfg, tag, slot, coreset, mask, base)
    occasion(sc, cfg, 0x17, 19, 0, 0b001, 416, [(SI_RNTI, dict(ss=0, al=4))])
    sc.sync()

    sc.say("ten common sets on one CORESET")
    common = common_config()
    sc.configure(common, previous=cfg)
    occasion(sc, common, 0x20, 6, 1, 0x3FF, 0, [(SI_RNTI, dict(al=16))])
    occasion(sc, common, 0x21, 7, 1, 0x3FF, 400, [(SI_RNTI, dict(al=4, m=3)),
                                                  (SI_RNTI, dict(al=8, m=0))])
    sc.sync()
    sc.say("raw limit")
    double = common_config(classes=0b11)
    sc.configure(double, previous=common)
    sc.wait_commit()
    occasion(sc, double, 0x22, 8, 1, 0x3FF, 0)
    occasion(sc, double, 0x23, 9, 1, 0x07F, 0, [(SI_RNTI, dict(al=8, cls=1))])
    sc.sync()
    return sc
