# M_max taken from scheduled cells moves the scheduling cell's own candidates

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe, pick

C_RNTI = 0x5A0F
SET_CELLS = 1       # M_max from cell 2 at AL2 and from cell 1 at AL4
SET_ALONE = 3       # the same counts as entry 0 of SET_CELLS, without cross-carrier entries
COUNTS = [0, 2, 2, 1, 0]


def config():
    cfg = Config(numerology=1, list_size=4, cell_id=12, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=2)
    cfg.cells[2] = CellCfg(configured=True, n_ci=6)
    cfg.coresets[2] = CoresetCfg(enable=True, num_groups=24, duration=2, bundle_size=6)
    cells = SearchSpaceCfg(enable=True, coreset=2, common=False, class_mask=1 << 0,
                           rnti_mask=0b1, num_candidates=COUNTS)
    cells.cells[1] = SsCellCfg(configured=True, class_mask=1 << 4, num_candidates=[0, 1, 5, 1, 0])
    cells.cells[2] = SsCellCfg(configured=True, class_mask=1 << 8, num_candidates=[0, 6, 1, 0, 0])
    cfg.search_spaces[SET_CELLS] = cells
    cfg.search_spaces[SET_ALONE] = SearchSpaceCfg(enable=True, coreset=2, common=False,
                                                  class_mask=1 << 0, rnti_mask=0b1,
                                                  num_candidates=COUNTS)
    for size_class, size in ((0, 64), (4, 40), (8, 52)):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def own_hashing():
    """The configuration with the cross-carrier entries of SET_CELLS cleared."""
    cfg = config()
    for cell in (1, 2):
        cfg.search_spaces[SET_CELLS].cells[cell].configured = False
    return cfg


def build():
    sc = Scenario("cell_mmax", seed=808)
    cfg = config()
    sc.start_committed(cfg)

    for tag, slot, cells, base in ((0xA1, 4, 0b0111, 0), (0xA2, 15, 0b0001, 400),
                                   (0xA3, 19, 0b0101, 0)):
        cmd = Command(tag=tag, slot=slot, coreset=2, search_space_mask=1 << SET_CELLS |
                      1 << SET_ALONE, cell_mask=cells, llr_base=base)
        describe(sc, cfg, cmd)
        occasion = candidates.generate(cfg, cmd)
        reference = candidates.generate(own_hashing(), cmd)

        # Entry 0 at m = 1 must sit elsewhere than with its own counts, where SET_ALONE is
        for al in (2, 4):
            moved = decodes(occasion, ss=SET_CELLS, cell=0, al=al, m=1)[0]
            own = decodes(reference, ss=SET_CELLS, cell=0, al=al, m=1)[0]
            alone = decodes(occasion, ss=SET_ALONE, al=al, m=1)[0]
            if moved.first_cce == own.first_cce or alone.first_cce != own.first_cce:
                raise AssertionError(f"occasion {tag:#x} AL{al}: CCE {moved.first_cce}, "
                                     f"{own.first_cce} with its own counts")
        wanted = [(C_RNTI, dict(ss=SET_CELLS, cell=0, al=2, m=1)),
                  (C_RNTI, dict(ss=SET_CELLS, cell=0, al=4, m=1)),
                  (C_RNTI, dict(ss=SET_ALONE, al=4, m=1))]
        used = set()
        sends = pick(sc, cfg, cmd, wanted, used)
        if cells & 0b0110:
            extra = [(C_RNTI, dict(ss=SET_CELLS, cell=c)) for c in (1, 2) if cells >> c & 1]
            sends += pick(sc, cfg, cmd, extra, used)
        sc.say(f"occasion {tag:#04x}: sends on raw candidates {[raw for raw, _, _ in sends]}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.read(CNT_HITS)
    return sc
