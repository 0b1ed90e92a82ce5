# One occasion of four cells split over two commands by cell mask

from plw_vectors import (CNT_HITS, CNT_TRIALS, LLR_RELEASE, Command, Config, CoresetCfg,
                         RntiCfg, Scenario, SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick, soft_bits

C_RNTI = 0x2F40
SI_RNTI = 0xFFFF
SET_COMMON = 0
SET_CELLS = 1
BASE = 120

# Two classes per cell (0_1 and 1_1), all sizes apart, so that no candidate merges
CELL_CLASSES = ((1, 2), (5, 6), (9, 10), (13, 14))
CELL_SIZES = ((50, 62), (52, 64), (54, 66), (56, 68))


def config():
    """A scheduling cell and three scheduled cells, each within the limits of one cell."""
    cfg = Config(numerology=1, list_size=2, cell_id=515, c_rnti=C_RNTI)
    for cell, n_ci in ((1, 1), (2, 2), (3, 3)):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=n_ci)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=24, duration=2, bundle_size=6)
    cfg.search_spaces[SET_COMMON] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                                   class_mask=1 << 0, rnti_mask=0b10,
                                                   num_candidates=[0, 0, 4, 2, 1])
    counts = [0, 2, 3, 2, 1]
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, rnti_mask=0b01,
                        class_mask=(1 << CELL_CLASSES[0][0]) | (1 << CELL_CLASSES[0][1]),
                        num_candidates=counts)
    for cell in (1, 2, 3):
        first, second = CELL_CLASSES[cell]
        ss.cells[cell] = SsCellCfg(configured=True, class_mask=(1 << first) | (1 << second),
                                   num_candidates=counts)
    cfg.search_spaces[SET_CELLS] = ss
    cfg.size_classes[0].payload_size, cfg.size_classes[0].rnti_mask = 41, 0b10
    for classes, sizes in zip(CELL_CLASSES, CELL_SIZES):
        for size_class, size in zip(classes, sizes):
            cfg.size_classes[size_class].payload_size = size
            cfg.size_classes[size_class].rnti_mask = 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def command(tag, cells, slot=7):
    return Command(tag=tag, slot=slot, coreset=0,
                   search_space_mask=1 << SET_COMMON | 1 << SET_CELLS, cell_mask=cells,
                   llr_base=BASE)


def wanted(cells):
    """A 0_1 DCI at AL2 and a 1_1 DCI at AL4 for each cell, and SI in the common set."""
    sends = [(SI_RNTI, dict(ss=SET_COMMON, al=8))] if cells & 1 else []
    for cell in range(4):
        if cells >> cell & 1:
            first, second = CELL_CLASSES[cell]
            sends += [(C_RNTI, dict(cell=cell, cls=second, al=4)),
                      (C_RNTI, dict(cell=cell, cls=first, al=2))]
    return sends


def build():
    sc = Scenario("cell_split", seed=505)
    cfg = config()
    sc.start_committed(cfg)

    sc.say("the four cells in one command are over the decode limit")
    whole = command(0x70, 0b1111)
    occasion = candidates.generate(cfg, whole)
    if occasion.error != candidates.ERROR_CANDIDATE_LIMIT:
        raise AssertionError(f"one command for all cells: model code {occasion.error}")
    sc.push(whole)

    sc.say("the same occasion as cells 0 and 1, then cells 2 and 3, over one LLR region")
    first, second = command(0x71, 0b0011), command(0x72, 0b1100)
    for cmd in (first, second):
        describe(sc, cfg, cmd)
    used = set()
    first_sends = pick(sc, cfg, first, wanted(first.cell_mask), used)
    second_soft = [soft_bits(sc, cfg, second, *send)
                   for send in pick(sc, cfg, second, wanted(second.cell_mask), used)]
    image = sc.image(cfg, first, first_sends, soft=second_soft)
    sc.push(first, image, share=2)
    sc.push(second)
    sc.sync()
    sc.read(LLR_RELEASE)
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)

    sc.say("the next occasion reuses the region once the second command is released")
    for tag, cells in ((0x73, 0b0101), (0x74, 0b1010)):
        cmd = command(tag, cells, slot=8)
        describe(sc, cfg, cmd)
        sc.push(cmd, sc.image(cfg, cmd, pick(sc, cfg, cmd, wanted(cells))))
    sc.sync()
    sc.read(LLR_RELEASE)
    return sc
