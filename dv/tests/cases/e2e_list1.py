# End to end at list size 1

from plw_vectors import (CNT_HITS, CNT_OCCASIONS, CNT_TRIALS, Command, Config, CoresetCfg,
                         FieldCfg, RntiCfg, Scenario, SearchSpaceCfg, candidates)

C_RNTI = 0x4601
SI_RNTI = 0xFFFF
P_RNTI = 0xFFFE
RA_RNTI = 0x0011
TC_RNTI = 0x2B07


def coresets():
    return [
        CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6),
        CoresetCfg(enable=True, num_groups=8, duration=2, interleaved=True, bundle_size=6,
                   interleaver_size=2, shift_index=7),
        CoresetCfg(enable=True, num_groups=6, duration=3, interleaved=True, bundle_size=3,
                   interleaver_size=3, shift_index=100, scrambling_id_valid=True,
                   scrambling_id=0x9A5),
    ]


def config_a():
    cfg = Config(numerology=1, list_size=1, cell_id=503, c_rnti=C_RNTI)
    cfg.coresets = coresets()
    sets = cfg.search_spaces
    sets[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0011,
                             rnti_mask=0b0111, num_candidates=[2, 2, 2, 1, 1])
    sets[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b0100,
                             rnti_mask=0b0001, num_candidates=[1, 1, 2, 2, 0])
    sets[2] = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=0b1010,
                             rnti_mask=0b1001, num_candidates=[0, 2, 2, 2, 1])
    sets[3] = SearchSpaceCfg(enable=True, coreset=1, common=True, class_mask=0b0010,
                             rnti_mask=0b0110, num_candidates=[0, 0, 2, 1, 0])
    sets[4] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0001,
                             rnti_mask=0b0010, num_candidates=[2, 0, 0, 0, 0])
    sets[5] = SearchSpaceCfg(enable=True, coreset=2, common=False, class_mask=0b0101,
                             rnti_mask=0b0001, num_candidates=[0, 2, 2, 2, 1])
    classes = cfg.size_classes
    classes[0].payload_size, classes[0].rnti_mask = 12, 0b0011
    classes[1].payload_size, classes[1].rnti_mask = 40, 0b1111
    classes[2].payload_size, classes[2].rnti_mask = 140, 0b0001
    classes[3].payload_size, classes[3].rnti_mask = 70, 0b1001
    classes[1].fields = [FieldCfg(0, 1), FieldCfg(1, 16), FieldCfg(17, 5), FieldCfg(39, 1)]
    classes[2].fields = [FieldCfg(0, 32), FieldCfg(100, 32), FieldCfg(108, 32), FieldCfg(139, 1)]
    classes[3].fields = [FieldCfg(3, 7), FieldCfg(0, 0), FieldCfg(60, 10), FieldCfg(10, 20)]
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=P_RNTI)
    cfg.rntis[3] = RntiCfg(enable=True, value=RA_RNTI)
    return cfg


def config_b():
    """Other payload sizes on the same sets."""
    cfg = config_a()
    for c, size in enumerate((25, 57, 99, 128)):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].fields = [FieldCfg(0, 8), FieldCfg(size - 9, 9), FieldCfg(5, 0),
                                      FieldCfg(11, 3)]
    cfg.rntis[4] = RntiCfg(enable=True, value=TC_RNTI)
    cfg.search_spaces[0].rnti_mask = 0b10111
    cfg.size_classes[1].rnti_mask = 0b11111
    return cfg


def describe(sc, cfg, cmd):
    occasion = candidates.generate(cfg, cmd)
    kinds = {}
    for cand in occasion.candidates:
        kinds[cand.kind] = kinds.get(cand.kind, 0) + 1
    sc.say(f"occasion {cmd.tag:#04x}: CORESET {cmd.coreset}, {occasion.raw_count} candidates "
           f"{kinds}")


def occasion(sc, cfg, cmd, sends):
    describe(sc, cfg, cmd)
    image = sc.image(cfg, cmd, [sc.send(cfg, cmd, rnti, **where) for rnti, where in sends])
    sc.push(cmd, image)


def build():
    sc = Scenario("e2e_list1", seed=33)
    cfg = config_a()
    sc.start_committed(cfg, watchdog=400000)

    sc.say("non-interleaved CORESET, common and UE-specific sets, shared candidates")
    sc.say("UE-specific set 1 of occasion 0x24 wraps the CORESET end (first CCEs 6, 12, 4)")
    occasion(sc, cfg, Command(tag=0x11, slot=3, coreset=0, search_space_mask=0b10011,
                              llr_base=0),
             [(C_RNTI, dict(ss=0, al=4, m=0, cls=1)),
              (SI_RNTI, dict(ss=0, al=1, m=1, cls=0))])
    sc.say("interleaved CORESET of duration 2")
    occasion(sc, cfg, Command(tag=0x12, slot=7, coreset=1, search_space_mask=0b01100,
                              llr_base=120),
             [(RA_RNTI, dict(ss=2, al=2, m=1, cls=3)),
              (P_RNTI, dict(ss=3, al=4, m=0, cls=1))])
    sc.say("interleaved CORESET of duration 3 with UE-specific scrambling")
    occasion(sc, cfg, Command(tag=0x13, slot=12, coreset=2, search_space_mask=0b100000,
                              llr_base=360),
             [(C_RNTI, dict(ss=5, al=8, m=0, cls=0)),
              (C_RNTI, dict(ss=5, al=2, m=0, cls=2))])
    sc.say("aggregation level 16 with 140 bits, two sizes on one CCE set")
    occasion(sc, cfg, Command(tag=0x14, slot=19, coreset=0, search_space_mask=0b00001,
                              llr_base=600),
             [(SI_RNTI, dict(ss=0, al=16, m=0, cls=1))])
    occasion(sc, cfg, Command(tag=0x15, slot=0, coreset=2, search_space_mask=0b100000,
                              llr_base=0),
             [(C_RNTI, dict(ss=5, al=16, m=0, cls=2))])
    sc.say("noise only")
    occasion(sc, cfg, Command(tag=0x16, slot=9, coreset=1, search_space_mask=0b01100,
                              llr_base=120), [])
    sc.sync()
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)

    sc.say("other payload sizes after a commit")
    new = config_b()
    sc.configure(new, previous=cfg)
    for tag, slot, coreset, mask, base, sends in (
            (0x21, 1, 0, 0b10011, 0, [(TC_RNTI, dict(ss=0, al=2, m=1, cls=1)),
                                      (C_RNTI, dict(ss=1, al=4, m=0, cls=2))]),
            (0x22, 2, 1, 0b01100, 200, [(C_RNTI, dict(ss=2, al=8, m=0, cls=3)),
                                        (SI_RNTI, dict(ss=3, al=4, m=0, cls=1))]),
            (0x23, 15, 2, 0b100000, 600, [(C_RNTI, dict(ss=5, al=4, m=0, cls=0)),
                                          (C_RNTI, dict(ss=5, al=2, m=0, cls=2))]),
            (0x24, 16, 0, 0b00011, 0, [(C_RNTI, dict(ss=1, al=2, m=0, cls=2))])):
        occasion(sc, new, Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask,
                                  llr_base=base), sends)
    sc.sync()
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_HITS)
    return sc
