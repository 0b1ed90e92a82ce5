# A configured cell left out of the command's cell mask still sets M_max

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe, span

C_RNTI = 0x70E1
SET_CELLS = 2


def config():
    cfg = Config(numerology=1, list_size=2, cell_id=260, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=1)
    cfg.cells[2] = CellCfg(configured=True, n_ci=3)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=24, duration=2, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=1 << 0,
                        rnti_mask=0b1, num_candidates=[0, 1, 2, 2, 0])
    ss.cells[1] = SsCellCfg(configured=True, class_mask=1 << 4, num_candidates=[0, 1, 2, 2, 0])

    # Cell 2 has the most candidates at AL4 and AL8, so it sets M_max for all three
    ss.cells[2] = SsCellCfg(configured=True, class_mask=1 << 8, num_candidates=[0, 0, 6, 4, 0])
    cfg.search_spaces[SET_CELLS] = ss
    for size_class, size in ((0, 57), (4, 61), (8, 45)):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def without_cell2():
    """The hashing that would follow if cell 2's entry were cleared instead."""
    cfg = config()
    cfg.search_spaces[SET_CELLS].cells[2].configured = False
    return cfg


def moved(cfg, cmd, cell, al, m):
    """The decode, checked to sit elsewhere when cell 2's entry does not count."""
    here = decodes(candidates.generate(cfg, cmd), cell=cell, al=al, m=m)[0]
    there = decodes(candidates.generate(without_cell2(), cmd), cell=cell, al=al, m=m)[0]
    if span(here) & span(there):
        raise AssertionError(f"cell {cell} AL{al} m = {m} does not move with M_max")
    return here


def send(sc, cfg, cand):
    return cand.raw_idx, sc.payload(cfg.size_classes[cand.size_class].payload_size), C_RNTI


def build():
    sc = Scenario("cell_left_out", seed=404)
    cfg = config()
    sc.start_committed(cfg)

    for tag, slot, cells, base in ((0x41, 11, 0b0011, 0), (0x42, 12, 0b0111, 400),
                                   (0x43, 11, 0b0101, 0), (0x44, 17, 0b0011, 400)):
        cmd = Command(tag=tag, slot=slot, coreset=1, search_space_mask=1 << SET_CELLS,
                      cell_mask=cells, llr_base=base)
        sc.say(f"cell mask {cells:04b}, cell 2 {'monitored' if cells & 4 else 'left out'}")
        occasion = describe(sc, cfg, cmd)
        if any(cand.cell not in [c for c in range(4) if cells >> c & 1]
               for cand in occasion.candidates):
            raise AssertionError(f"occasion {tag:#x} has a candidate of an unmasked cell")

        # Check that every masked cell's candidates sit where they sit with all cells masked
        every = candidates.generate(cfg, Command(tag=tag, slot=slot, coreset=1,
                                                 search_space_mask=1 << SET_CELLS,
                                                 cell_mask=0b0111, llr_base=base))
        places = {(c.cell, c.level, c.m, c.size_class): c.first_cce for c in every.candidates}
        if any(places[(c.cell, c.level, c.m, c.size_class)] != c.first_cce
               for c in occasion.candidates):
            raise AssertionError(f"occasion {tag:#x}: candidates move with the cell mask")
        sends = []
        if cells & 1:
            sends.append(moved(cfg, cmd, 0, 4, 1))
        if cells & 2:
            sends.append(moved(cfg, cmd, 1, 8, 1))
        if cells & 4:
            used = set().union(*(span(cand) for cand in sends))
            sends.append(next(cand for cand in decodes(occasion, cell=2)
                              if not span(cand) & used))
        sc.push(cmd, sc.image(cfg, cmd, [send(sc, cfg, cand) for cand in sends]))
    sc.sync()
    sc.read(CNT_HITS)
    return sc
