# Largest occasion decoded in full, and the commands just past it

from plw_vectors import (CFG_ERROR, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x4A3B
SI_RNTI = 0xFFFF
MAX_RAW_CANDIDATES = 96
MAX_DECODES = 64


def largest_config():
    """Two common sets of 8/8/8/8 on a 45-group, 3-symbol CORESET, the first over two classes,
    so that the second set repeats every candidate of the first class, and two sets of one
    AL1 candidate that push an occasion past either limit."""
    cfg = Config(numerology=1, list_size=2, cell_id=501, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=3, bundle_size=6)
    for s, classes in ((0, 0b011), (1, 0b001)):
        cfg.search_spaces[s] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                              class_mask=classes, rnti_mask=0b11,
                                              num_candidates=[8, 8, 8, 8, 0])
    for s, classes in ((2, 0b001), (3, 0b100)):
        cfg.search_spaces[s] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                              class_mask=classes, rnti_mask=0b11,
                                              num_candidates=[1, 0, 0, 0, 0])
    for c, size in enumerate((40, 60, 80)):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].rnti_mask = 0b11
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def unlimited_counts(cfg, cmd):
    """Raw candidates and decodes of a command as if neither limit applied."""
    limits = candidates.MAX_RAW_CANDIDATES, candidates.MAX_DECODES
    candidates.MAX_RAW_CANDIDATES = candidates.MAX_DECODES = 1 << 10
    try:
        occ = candidates.generate(cfg, cmd)
    finally:
        candidates.MAX_RAW_CANDIDATES, candidates.MAX_DECODES = limits
    return occ.raw_count, len(occ.decodes())


def occasion(sc, cfg, tag, mask, slot, error, counts, wanted=()):
    """Push one command after checking its counts and the model's status against the limits."""
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=mask, llr_base=0)
    occ = candidates.generate(cfg, cmd)
    raw, decodes = unlimited_counts(cfg, cmd)
    text = (f"occasion {tag:#04x} mask {mask:#06b}: {raw} raw, {decodes} decodes, model status "
            f"{occ.status} {occ.error}")
    print(text)
    sc.say(text)
    if (raw, decodes) != counts or occ.error != error:
        raise AssertionError(f"occasion {tag:#x}: {raw} raw, {decodes} decodes, error {occ.error}, "
                             f"not {counts[0]}, {counts[1]}, error {error}")
    if error == 0 and (occ.raw_count, len(occ.decodes())) != counts:
        raise AssertionError(f"occasion {tag:#x}: accepted with {occ.raw_count} raw and "
                             f"{len(occ.decodes())} decodes")
    image = sc.image(cfg, cmd, sc.pick(cfg, cmd, list(wanted))) if error == 0 else None
    sc.push(cmd, image)


def build():
    if (candidates.MAX_RAW_CANDIDATES, candidates.MAX_DECODES) != (MAX_RAW_CANDIDATES, MAX_DECODES):
        raise AssertionError("the model's candidate limits differ from the specification's")
    sc = Scenario("largest_occasion", seed=96)
    sc.watchdog(400000)
    sc.start(ring_size=7)
    cfg = largest_config()
    sc.say("four common sets on one 45-group, 3-symbol CORESET")
    sc.configure(cfg)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)

    # Decode the largest occasion, with DCIs on the first, a middle and the last decode
    sc.say(f"{MAX_RAW_CANDIDATES} candidates, {MAX_DECODES} decodes")
    occasion(sc, cfg, 0x60, 0b0011, 7, 0, (MAX_RAW_CANDIDATES, MAX_DECODES),
             [(SI_RNTI, dict(ss=0, al=1, cls=0, m=0)), (C_RNTI, dict(ss=0, al=8, cls=1, m=7)),
              (C_RNTI, dict(ss=0, al=4, cls=0, m=3))])
    sc.sync()

    # Go one past either limit, then repeat the largest occasion in another slot
    sc.say("one past each limit")
    occasion(sc, cfg, 0x61, 0b0111, 8, candidates.ERROR_RAW_LIMIT,
             (MAX_RAW_CANDIDATES + 1, MAX_DECODES))
    occasion(sc, cfg, 0x62, 0b1001, 8, candidates.ERROR_CANDIDATE_LIMIT,
             (MAX_DECODES + 1, MAX_DECODES + 1))
    occasion(sc, cfg, 0x63, 0b1011, 8, candidates.ERROR_RAW_LIMIT,
             (MAX_RAW_CANDIDATES + 1, MAX_DECODES + 1))
    occasion(sc, cfg, 0x64, 0b0011, 19, 0, (MAX_RAW_CANDIDATES, MAX_DECODES),
             [(C_RNTI, dict(ss=0, al=2, cls=1, m=5)), (SI_RNTI, dict(ss=0, al=1, cls=0, m=7))])
    sc.sync()
    return sc
