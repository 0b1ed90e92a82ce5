# Abort

from plw_vectors import (Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg,
                         candidates)

C_RNTI = 0x2468
COUNTED_DELAYS = (0, 1500, 3000, 4500)


def config(payload=100, list_size=8):
    cfg = Config(numerology=0, list_size=list_size, cell_id=600, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b11,
                                          rnti_mask=0b1, num_candidates=[0, 4, 4, 2, 1])
    cfg.size_classes[0].payload_size = payload
    cfg.size_classes[0].rnti_mask = 0b1
    cfg.size_classes[1].payload_size = 30
    cfg.size_classes[1].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def single_decode_config():
    cfg = config()
    # Set 1 holds one AL16 candidate, so each of its commands has a single decode
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b01,
                                          rnti_mask=0b1, num_candidates=[0, 0, 0, 0, 1])
    return cfg


def occasion(sc, cfg, tag, base, hits=True):
    cmd = Command(tag=tag, slot=tag % 10, coreset=0, search_space_mask=0b1, llr_base=base)
    wanted = [(C_RNTI, dict(al=8, cls=0)), (C_RNTI, dict(al=2, cls=1))] if hits else []
    sc.say(f"occasion {tag:#04x}: {len(candidates.generate(cfg, cmd).decodes())} decodes, "
           f"{len(wanted)} sent")
    sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted)))


def build():
    sc = Scenario("abort", seed=88)
    cfg = config()
    sc.start_committed(cfg)

    sc.say("abort a command whose list is built before its first decode")
    occasion(sc, cfg, 0xA1, 0, hits=False)
    occasion(sc, cfg, 0xB1, 320)
    sc.wait_llr(1)
    sc.wait(3000)
    sc.abort(0xB1, completed=0)
    sc.sync()

    sc.say("abort in the middle of a decode, then the queue goes on")
    occasion(sc, cfg, 0xA2, 640, hits=False)
    occasion(sc, cfg, 0xC1, 0)
    sc.wait_llr(1)
    sc.wait(4000)
    sc.abort_any(0xA2)
    sc.sync()

    sc.say("abort of a tag that is not in the block has no effect")
    sc.abort(0xEE, completed=None)
    occasion(sc, cfg, 0xC2, 320)
    sc.sync()

    # The decodes that have returned at the abort depend on the core count, so the summary is
    # taken from CNT_TRIALS read just before and after the abort
    for key, delay in enumerate(COUNTED_DELAYS):
        tag = 0xD0 + key
        sc.say(f"abort {delay} cycles after the first read, placed by the count of decodes")
        sc.trials_base(key)
        occasion(sc, cfg, tag, 640, hits=False)
        sc.wait_llr(1)
        sc.wait(delay)
        sc.poller(False)
        sc.abort_counted(tag, key)
        sc.poller(True)
        sc.sync()
    return sc
