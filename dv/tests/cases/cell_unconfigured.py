# Cross-carrier entries with CONFIGURED clear take no part, even where the cell mask names them

from plw_vectors import (CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe, span

C_RNTI = 0x3B07
SET_CELLS = 4
N_CI = (0, 1, 4, 6)

# Counts of entries 0 and 1, which take part, and of entries 2 and 3, which have CONFIGURED
# clear. Entry 2 has the most candidates at AL4 and AL8, so it would set M_max there if it
# counted. Entry 3 over three classes would add 120 raw candidates, past the raw limit.
COUNTS_OWN = [0, 2, 2, 1, 0]
COUNTS_CELL1 = [0, 1, 2, 1, 0]
COUNTS_CELL2 = [0, 0, 6, 4, 0]
COUNTS_CELL3 = [8, 8, 8, 8, 8]


def config(cell2=False, cell3=False):
    cfg = Config(numerology=1, list_size=2, cell_id=145, c_rnti=C_RNTI)
    for cell in (1, 2, 3):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=N_CI[cell])
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=24, duration=2, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 0,
                        rnti_mask=0b1, num_candidates=COUNTS_OWN)
    ss.cells[1] = SsCellCfg(configured=True, class_mask=1 << 4, num_candidates=COUNTS_CELL1)
    ss.cells[2] = SsCellCfg(configured=cell2, class_mask=1 << 8,
                            num_candidates=COUNTS_CELL2)
    ss.cells[3] = SsCellCfg(configured=cell3,
                            class_mask=1 << 12 | 1 << 13 | 1 << 14, num_candidates=COUNTS_CELL3)
    cfg.search_spaces[SET_CELLS] = ss
    for size_class, size in ((0, 44), (4, 52), (8, 60), (12, 36), (13, 48), (14, 64)):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def without_entries():
    """The same set with entries 2 and 3 cleared to their reset values."""
    cfg = config()
    cfg.search_spaces[SET_CELLS].cells[2] = SsCellCfg()
    cfg.search_spaces[SET_CELLS].cells[3] = SsCellCfg()
    return cfg


def checked(cfg, cmd):
    """The occasion, checked against the specification: only entries 0 and 1 give candidates,
    at the places they have with entries 2 and 3 cleared, and within the raw limit that
    entry 3 would break."""
    occasion = candidates.generate(cfg, cmd)
    cleared = candidates.generate(without_entries(), cmd)
    counted = candidates.generate(config(cell2=True), cmd)
    over = candidates.generate(config(cell2=True, cell3=True), cmd)
    if occasion.status != candidates.STATUS_OK:
        raise AssertionError(f"occasion {cmd.tag:#x}: model status {occasion.status}")
    if any(cand.cell not in (0, 1) for cand in occasion.candidates):
        raise AssertionError(f"occasion {cmd.tag:#x}: a candidate of an unconfigured entry")
    places = [(c.cell, c.level, c.m, c.size_class, c.first_cce) for c in occasion.candidates]
    if places != [(c.cell, c.level, c.m, c.size_class, c.first_cce)
                  for c in cleared.candidates]:
        raise AssertionError(f"occasion {cmd.tag:#x}: candidates differ from the cleared set")
    if cmd.cell_mask & 0b1000 and over.error != candidates.ERROR_RAW_LIMIT:
        raise AssertionError(f"occasion {cmd.tag:#x}: entry 3 counted gives {over.error}")
    return occasion, counted


def moved_sends(sc, cfg, cmd, occasion, counted):
    """Sends on decodes of entries 0 and 1 at AL4 and AL8 that sit elsewhere when entry 2
    counts toward M_max, so that a block that counts it misses them."""
    others = {(c.cell, c.level, c.m, c.size_class): c.first_cce for c in counted.candidates
              if c.cell in (0, 1)}
    used = set()
    sends = []
    for cand in decodes(occasion):
        key = (cand.cell, cand.level, cand.m, cand.size_class)
        if cand.level not in (4, 8) or others.get(key, cand.first_cce) == cand.first_cce:
            continue
        if not span(cand) & used:
            used |= span(cand)
            size = cfg.size_classes[cand.size_class].payload_size
            sends.append((cand.raw_idx, sc.payload(size), C_RNTI))
    cells = {occasion.candidates[raw].cell for raw, _, _ in sends}
    if cells != {0, 1}:
        raise AssertionError(f"occasion {cmd.tag:#x}: moved sends only on cells {cells}")
    return sends


def build():
    sc = Scenario("cell_unconfigured", seed=1811)
    cfg = config()
    sc.start_committed(cfg)

    for tag, slot, cells, base in ((0xB1, 3, 0b0111, 0), (0xB2, 9, 0b1111, 400),
                                   (0xB3, 14, 0b1011, 0), (0xB4, 17, 0b0011, 400)):
        sc.say(f"cell mask {cells:04b}, entries 2 and 3 of set {SET_CELLS} not configured")
        cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=1 << SET_CELLS,
                      cell_mask=cells, llr_base=base)
        describe(sc, cfg, cmd)
        occasion, counted = checked(cfg, cmd)
        sends = moved_sends(sc, cfg, cmd, occasion, counted)
        sc.say(f"occasion {tag:#04x}: sends on raw candidates {[raw for raw, _, _ in sends]}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
