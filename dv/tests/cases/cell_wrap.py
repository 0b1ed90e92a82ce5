# Candidates that n_CI pushes across the end of the CORESET

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, span

# With this C-RNTI, Y of CORESET 0 in slot 0 is 65,536, the largest value, so that the hashing
# reduces its widest input there: Y + m x N_CCE / (L x M_max) + 7
C_RNTI = 3765
SET_WIDE = 1
SET_INTERLEAVED = 2


def config():
    cfg = Config(numerology=0, list_size=2, cell_id=999, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=7)
    cfg.cells[2] = CellCfg(configured=True, n_ci=3)
    cfg.cells[3] = CellCfg(configured=True, n_ci=1)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=15, duration=3, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=2, interleaved=True,
                                 bundle_size=2, interleaver_size=2, shift_index=11)
    wide = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 1,
                          rnti_mask=0b1, num_candidates=[2, 2, 2, 1, 1])
    wide.cells[1] = SsCellCfg(configured=True, class_mask=1 << 5, num_candidates=[2, 2, 2, 1, 1])
    wide.cells[2] = SsCellCfg(configured=True, class_mask=1 << 9, num_candidates=[1, 1, 1, 1, 0])
    cfg.search_spaces[SET_WIDE] = wide
    interleaved = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=1 << 2,
                                 rnti_mask=0b1, num_candidates=[0, 2, 2, 1, 0])
    interleaved.cells[3] = SsCellCfg(configured=True, class_mask=1 << 13,
                                     num_candidates=[0, 3, 1, 1, 0])
    interleaved.cells[1] = SsCellCfg(configured=True, class_mask=1 << 13,
                                     num_candidates=[0, 1, 1, 0, 0])
    cfg.search_spaces[SET_INTERLEAVED] = interleaved
    for size_class, size in ((1, 20), (5, 28), (9, 36), (2, 24), (13, 32)):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def wrapped(cfg, cmd, cand):
    """Whether n_CI carried the candidate past the last start position to the CORESET start."""
    if cand.n_ci == 0:
        return False
    num_cces = cfg.coresets[cmd.coreset].num_cces
    positions = num_cces // cand.level
    without = cand.first_cce // cand.level - cand.n_ci
    return without % positions + cand.n_ci >= positions


def build():
    sc = Scenario("cell_wrap", seed=717)
    cfg = config()
    sc.start_committed(cfg)

    for tag, slot, coreset, mask, base in ((0x90, 0, 0, 1 << SET_WIDE, 0),
                                           (0x91, 6, 0, 1 << SET_WIDE, 500),
                                           (0x92, 3, 1, 1 << SET_INTERLEAVED, 0),
                                           (0x93, 8, 1, 1 << SET_INTERLEAVED, 200)):
        cmd = Command(tag=tag, slot=slot, coreset=coreset, search_space_mask=mask,
                      cell_mask=0b1111 if coreset else 0b0111, llr_base=base)
        occasion = describe(sc, cfg, cmd)
        moved = [cand for cand in occasion.decodes() if wrapped(cfg, cmd, cand)]

        # Send on the wrapped decodes, the largest level first, where their CCEs are free
        used = set()
        sends = []
        for cand in sorted(moved, key=lambda c: -c.level):
            if not span(cand) & used:
                used |= span(cand)
                size = cfg.size_classes[cand.size_class].payload_size
                sends.append((cand.raw_idx, sc.payload(size), C_RNTI))
        levels = sorted({occasion.candidates[raw].level for raw, _, _ in sends})
        if len(levels) < 2:
            raise AssertionError(f"occasion {tag:#x}: wrapped sends only at levels {levels}")
        sc.say(f"occasion {tag:#04x}: {len(moved)} decodes wrapped by n_CI, sends at levels "
               f"{levels}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.read(CNT_HITS)
    return sc
