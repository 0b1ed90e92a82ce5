# Flush with a commit marker in the queue

from plw_vectors import (QUEUE_STATUS, RING_SIZE, STATUS, Command, Config, CoresetCfg,
                         RntiCfg, Scenario, SearchSpaceCfg, candidates)

C_RNTI = 0x2468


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


def occasion(sc, cfg, tag, base, hits=True):
    cmd = Command(tag=tag, slot=tag % 10, coreset=0, search_space_mask=0b1, llr_base=base)
    wanted = [(C_RNTI, dict(al=8, cls=0)), (C_RNTI, dict(al=2, cls=1))] if hits else []
    sc.say(f"occasion {tag:#04x}: {len(candidates.generate(cfg, cmd).decodes())} decodes, "
           f"{len(wanted)} sent")
    sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted)))


def build():
    sc = Scenario("flush", seed=89)
    sc.watchdog(600000)
    sc.start(ring_size=6)
    cfg = config()
    sc.configure(cfg)
    sc.wait_commit()
    occasion(sc, cfg, 0xC2, 320)
    sc.sync()

    sc.say("flush with a commit marker in the queue")
    new = config(payload=77)
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0xF0, slot=1, coreset=0, search_space_mask=0), level=2, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, 2, progress=True)
    occasion(sc, cfg, 0xD1, 0)
    sc.configure(new, previous=cfg)
    occasion(sc, new, 0xD2, 320)
    occasion(sc, new, 0xD3, 640)
    sc.read(QUEUE_STATUS, 6, progress=True)
    sc.flush(in_queue=5)
    sc.read(QUEUE_STATUS, 6, progress=True)
    sc.ring(True)
    sc.sync()
    sc.read(STATUS)
    occasion(sc, new, 0xD4, 0)
    sc.sync()
    return sc
