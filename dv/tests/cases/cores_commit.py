# Commits that change the core count and the cell table with trials in flight

from plw_vectors import (CNT_HITS, CNT_TRIALS, STATUS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, placed

C_RNTI = 0x4E4E
SET_CELLS = 0
LONG_CLASS = 0      # 140 bits at AL16
SHORT_CLASS = 1     # 12 bits at AL1 and AL2


def config(cores, cells):
    """cells maps each configured scheduled cell to its n_CI; every cell has an entry in the
    set with the short class, and the scheduling cell has the worst trial too."""
    cfg = Config(numerology=1, list_size=8, cell_id=333, c_rnti=C_RNTI, cores=cores)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False,
                        class_mask=1 << LONG_CLASS | 1 << SHORT_CLASS, rnti_mask=0b1,
                        num_candidates=[1, 1, 0, 0, 1])
    for cell, n_ci in cells.items():
        cfg.cells[cell] = CellCfg(configured=True, n_ci=n_ci)
        ss.cells[cell] = SsCellCfg(configured=True, class_mask=1 << SHORT_CLASS,
                                   num_candidates=[1, 2, 0, 0, 0])
    cfg.search_spaces[SET_CELLS] = ss
    cfg.size_classes[LONG_CLASS].payload_size = 140
    cfg.size_classes[SHORT_CLASS].payload_size = 12
    for cls in cfg.size_classes[:2]:
        cls.rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


# Epochs in order: core count and cell table
EPOCHS = ((2, {1: 1}), (1, {1: 4, 2: 2}), (2, {2: 7, 3: 3}), (1, {1: 1}), (2, {1: 5, 2: 6, 3: 7}))


def commands(sc, cfg, first_tag, count):
    """count commands of every configured cell, each with the worst trial first and a DCI on
    it and on a short trial of each cell"""
    cells = cfg.configured_cell_mask()
    wanted = [(C_RNTI, dict(cell=0, cls=LONG_CLASS))]
    wanted += [(C_RNTI, dict(cell=c, cls=SHORT_CLASS)) for c in range(4) if cells >> c & 1]
    for number in range(count):
        tag = first_tag + number
        cmd, sends = placed(sc, cfg, lambda slot: Command(
            tag=tag, slot=slot, coreset=0, search_space_mask=1 << SET_CELLS, cell_mask=cells,
            llr_base=(tag % 2) * 400), wanted, [(tag + k) % 20 for k in range(20)])
        describe(sc, cfg, cmd)
        sc.push(cmd, sc.image(cfg, cmd, sends))


def build():
    sc = Scenario("cores_commit", seed=1606, cores=False)
    sc.watchdog(600000)
    sc.start(ring_size=6)
    previous = None
    for number, (cores, cells) in enumerate(EPOCHS):
        cfg = config(cores, cells)
        sc.say(f"commit of {cores} core{'s' if cores > 1 else ''} and cells {sorted(cells)} "
               f"behind the commands of the last epoch")
        if previous is not None:
            sc.wait_commit()
        sc.configure(cfg, previous=previous)
        sc.room()
        commands(sc, cfg, 0x10 * (number + 1), 3)
        previous = cfg
    sc.sync()
    sc.read(STATUS, mask=0xFF03)
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
