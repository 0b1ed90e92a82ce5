# Commit ordering, refused commits and queue overflow

from plw_vectors import (CFG_ERROR, GLOBAL, INT_CFG_ERROR, INT_QUEUE_OVERFLOW, INT_STATUS,
                         QUEUE_STATUS, RING_SIZE, STATUS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg, class_cfg)

C_RNTI = 0x4601
CFG_ERR_PENDING = 15


def config(payload):
    cfg = Config(numerology=1, list_size=1, cell_id=301, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b1,
                                          rnti_mask=0b1, num_candidates=[0, 2, 2, 1, 0])
    cfg.size_classes[0].payload_size = payload
    cfg.size_classes[0].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def occasion(sc, cfg, tag, slot, base):
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=0b1, llr_base=base)
    image = sc.image(cfg, cmd, [sc.send(cfg, cmd, C_RNTI, al=4, m=1)])
    return cmd, image


def build():
    sc = Scenario("commit_order", seed=22)
    sc.start(ring_size=5)
    old, new, late = config(40), config(60), config(90)

    sc.say("commands before a commit use the old sizes, after it the new ones")
    sc.configure(old)
    sc.wait_commit()
    before = [occasion(sc, old, tag, slot, base)
              for tag, slot, base in ((1, 4, 0), (2, 5, 100))]
    after = [occasion(sc, new, tag, slot, base)
             for tag, slot, base in ((3, 6, 200), (4, 7, 300))]
    for cmd, image in before:
        sc.push(cmd, image)
    sc.configure(new, commit=False, previous=old)
    sc.commit(err=0)
    sc.say("shadow writes right after the commit")
    sc.write(class_cfg(0), late.to_registers()[class_cfg(0)], err=0)
    for cmd, image in after:
        sc.push(cmd, image)
    sc.sync()
    sc.read(STATUS, 0x0200, mask=0xFF01)
    sc.read(class_cfg(0))
    sc.write(class_cfg(0), new.to_registers()[class_cfg(0)], err=0)

    sc.say("commit into a full queue")
    depth = sc.queue_depth
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    error_cmd = Command(tag=0x40, slot=1, coreset=0, search_space_mask=0)
    sc.fill(error_cmd, level=depth - 1, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, depth - 1, progress=True)
    sc.push(Command(tag=0x50, slot=2, coreset=0, search_space_mask=0), err=0)
    sc.read(QUEUE_STATUS, depth, progress=True)
    sc.push(Command(tag=0x51, slot=3, coreset=0, search_space_mask=0), err=1)
    sc.configure(late, commit=False, previous=new)
    sc.commit(err=1)
    sc.read(CFG_ERROR, 0)
    sc.read(STATUS, 0x0200, mask=0xFF01, progress=True)
    sc.read(INT_STATUS, INT_QUEUE_OVERFLOW, mask=INT_QUEUE_OVERFLOW | INT_CFG_ERROR,
            progress=True)
    sc.write(INT_STATUS, 0x7F, err=0)
    sc.ring(True)
    sc.sync()

    sc.say("second commit while one is pending")
    sc.ring(False)
    sc.fill(Command(tag=0x60, slot=1, coreset=0, search_space_mask=0), level=2, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, 2, progress=True)
    sc.commit(err=0)
    sc.read(STATUS, 0x0201, mask=0xFF01, progress=True)
    sc.commit(err=1)
    sc.read(CFG_ERROR, CFG_ERR_PENDING, mask=0xF1F)
    sc.read(INT_STATUS, INT_CFG_ERROR, mask=INT_CFG_ERROR, progress=True)
    sc.say("a pending commit is reported before a failing check")
    sc.write(GLOBAL, 0x00000030 | 301 << 16, err=0)
    sc.commit(err=1)
    sc.read(CFG_ERROR, CFG_ERR_PENDING, mask=0xF1F)
    sc.write(GLOBAL, late.to_registers()[GLOBAL], err=0)
    sc.write(class_cfg(0), config(120).to_registers()[class_cfg(0)], err=0)
    sc.ring(True)
    sc.sync()
    sc.read(STATUS, 0x0300, mask=0xFF01)
    cmd, image = occasion(sc, late, 5, 8, 400)
    sc.push(cmd, image)
    sc.sync()
    sc.read(class_cfg(0))
    return sc
