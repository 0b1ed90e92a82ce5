# Reset under traffic, AXI stalls and errors, ring full

from plw_vectors import (AXI_ERROR, AXI_SLVERR, AXI_DECERR, CMD_PUSH, CTRL,
                         CTRL_AXI_ERROR_CLEAR, INT_AXI_ERROR, INT_RING_FULL, INT_STATUS,
                         RING_WR_PTR, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)

C_RNTI = 0x1A2B
SI_RNTI = 0xFFFF


def config(list_size=1):
    cfg = Config(numerology=2, list_size=list_size, cell_id=77, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=12, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b01,
                                          rnti_mask=0b10, num_candidates=[0, 0, 2, 2, 1])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=0b10, rnti_mask=0b01,
                                          num_candidates=[2, 2, 2, 1, 0])
    cfg.size_classes[0].payload_size = 41
    cfg.size_classes[0].rnti_mask = 0b11
    cfg.size_classes[1].payload_size = 64
    cfg.size_classes[1].rnti_mask = 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def occasion(sc, cfg, tag, slot, base, hits=2):
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=0b11, llr_base=base)
    wanted = [(SI_RNTI, dict(ss=0, al=16))] if hits == 1 else [
        (SI_RNTI, dict(ss=0, al=8)), (C_RNTI, dict(ss=1, al=1)), (C_RNTI, dict(ss=1, al=2))]
    image = sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted[:hits]))
    sc.push(cmd, image)


def build():
    sc = Scenario("traffic", seed=44)
    sc.watchdog(400000)
    cfg = config(list_size=4)
    sc.start(ring_size=4)
    sc.configure(cfg)
    sc.wait_commit()

    sc.say("reset during a decode")
    for tag, slot in ((1, 3), (2, 4), (3, 5)):
        occasion(sc, cfg, tag, slot, 200 * (tag - 1))
    sc.wait_llr(1)
    sc.wait(700)
    sc.reset(cycles=2, prefix=True)
    sc.say("push in the first cycle after reset")
    sc.write(CMD_PUSH, 1, err=0)
    sc.first_access()
    sc.ring(True)
    sc.poller(True)
    sc.sync()
    sc.poller(False)
    sc.start(ring_size=4)
    sc.configure(cfg)
    sc.wait_commit()
    occasion(sc, cfg, 4, 6, 0)
    sc.sync()

    sc.say("AXI stalls on every channel")
    sc.axi(aw_stall=60, w_stall=40, b_stall=30)
    for tag in range(5, 9):
        occasion(sc, cfg, tag, tag, 200 * (tag % 4), hits=3)
    sc.sync()

    sc.say("ring full over several occasions, buffer reused only after release")
    sc.axi(aw_stall=20, w_stall=20, b_stall=5)
    sc.ring_pause(30000)
    for tag in range(9, 15):
        occasion(sc, cfg, tag, tag, 0, hits=3)
    sc.sync()
    sc.read(INT_STATUS, INT_RING_FULL, mask=INT_RING_FULL, progress=True)
    sc.write(INT_STATUS, INT_RING_FULL, err=0)

    sc.say("error response in the middle of four outstanding bursts")
    sc.axi(aw_stall=0, w_stall=0, b_stall=0, b_gather=4)
    sc.axi_error(1, AXI_SLVERR)
    ring_index = sc.model.block.ring_records + 1
    occasion(sc, cfg, 15, 15, 400, hits=3)
    sc.poll(AXI_ERROR, 1 | (ring_index & 0xFFFF) << 16, cycles=100000)
    sc.read(INT_STATUS, INT_AXI_ERROR, mask=INT_AXI_ERROR, progress=True)
    sc.read(RING_WR_PTR, ring_index & 0xFFFF, progress=True)
    sc.write(INT_STATUS, INT_AXI_ERROR, err=0)
    sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)
    sc.sync()
    sc.read(AXI_ERROR, 0, mask=1, progress=True)

    sc.say("decode error on the last burst of an occasion")
    sc.axi(aw_stall=10, w_stall=10, b_stall=40, b_gather=2)
    sc.axi_error(3, AXI_DECERR)
    ring_index = sc.model.block.ring_records + 3
    occasion(sc, cfg, 16, 16, 0, hits=3)
    occasion(sc, cfg, 17, 17, 200, hits=1)
    sc.poll(AXI_ERROR, 1 | (ring_index & 0xFFFF) << 16, cycles=100000)
    sc.wait(500)
    sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)
    sc.sync()
    return sc
