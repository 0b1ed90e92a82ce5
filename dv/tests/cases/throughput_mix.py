# Two cores against one on worst trials alternating with short ones

from plw_vectors import (QUEUE_STATUS, CellCfg, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x3A51
SMALL, BIG = 0, 1
COMMANDS = 16
TRIALS = 64
RATIO_PERCENT = 55
N_CI = {1: 1, 2: 2, 3: 5}


def config(cores):
    """A UE-specific set whose four cell entries alternate an AL2 candidate of 12 bits with an
    AL16 candidate of 140 bits, so that each command issues short, worst, short, worst"""
    cfg = Config(numerology=3, list_size=8, cell_id=211, c_rnti=C_RNTI, cores=cores)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=3, bundle_size=6)
    for cell, n_ci in N_CI.items():
        cfg.cells[cell] = CellCfg(configured=True, n_ci=n_ci)
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << SMALL,
                        rnti_mask=0b1, num_candidates=[0, 1, 0, 0, 0])
    for cell in (1, 2, 3):
        ss.cells[cell].configured = True
        ss.cells[cell].class_mask = 1 << (BIG if cell % 2 else SMALL)
        ss.cells[cell].num_candidates = [0, 0, 0, 0, 1] if cell % 2 else [0, 1, 0, 0, 0]
    cfg.search_spaces[0] = ss
    cfg.size_classes[SMALL].payload_size = 12
    cfg.size_classes[SMALL].rnti_mask = 0b1
    cfg.size_classes[BIG].payload_size = 140
    cfg.size_classes[BIG].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def occasion(sc, cfg):
    """First slot whose four candidates lie on separate CCEs, each with a DCI"""
    for slot in range(80):
        cmd = Command(tag=0, slot=slot, coreset=0, search_space_mask=0b1, cell_mask=0b1111)
        occasion = candidates.generate(cfg, cmd)
        decodes = occasion.decodes()
        order = [cand.level for cand in decodes]
        spans = [set(range(c.first_cce, c.first_cce + c.level)) for c in decodes]
        if order == [2, 16, 2, 16] and all(not a & b for i, a in enumerate(spans)
                                           for b in spans[i + 1:]):
            sends = sc.pick(cfg, cmd, [(C_RNTI, dict(cell=cell)) for cell in range(4)])
            return cmd, sc.image(cfg, cmd, sends)
    raise ValueError("no slot places the four candidates apart")


def run(sc, cfg, previous, cmd, image, tag, figure):
    sc.say(f"{TRIALS} trials at GLOBAL.CORES = {cfg.cores}, short and worst in turn")
    sc.configure(cfg, previous=previous)
    sc.wait_commit()
    for index in range(COMMANDS):
        # Keep the queue filled, pushing only while it has room
        if index >= sc.queue_depth:
            sc.poll(QUEUE_STATUS, 0, 1 << (sc.queue_depth.bit_length() - 1))
            sc.drain()
        cmd.tag = tag + index
        sc.push(cmd, image if index == 0 else None, share=COMMANDS)
        if index == 0:
            sc.throughput_start()
    sc.throughput_stop(TRIALS + COMMANDS, 0, figure)
    sc.sync()


def build():
    sc = Scenario("throughput_mix", seed=68, cores=False)
    sc.watchdog(200000)
    sc.start(ring_size=6)
    cmd, image = occasion(sc, config(1))
    run(sc, config(1), None, cmd, image, 0x10, 1)
    run(sc, config(2), config(1), cmd, image, 0x30, 2)
    sc.throughput_ratio(1, 2, RATIO_PERCENT)
    return sc
