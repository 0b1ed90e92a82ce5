# Carrier indicator in the DCI record, matching a cell of the candidate or none

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick

C_RNTI = 0x0C1F
SET_CELLS = 5

# Class, payload size and CIF position (None: no CIF) of each cell. Cells 0 and 1 have one size,
# so their candidates merge where both are monitored, and the merged one keeps class 0.
CELL_CLASSES = ((0, 60, 0), (4, 60, 10), (8, 45, 42), (12, 33, None))
N_CI = (0, 2, 5, 7)


def config():
    cfg = Config(numerology=0, list_size=8, cell_id=600, c_rnti=C_RNTI)
    for cell in (1, 2, 3):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=N_CI[cell])

    # Sixteen CCEs, so that n_CI 2 lands on the CCEs of another m at AL4 and AL8
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=1 << 0, rnti_mask=0b1,
                        num_candidates=[0, 0, 2, 1, 1])
    for cell, counts in ((1, [0, 0, 2, 1, 1]), (2, [0, 0, 1, 1, 0]), (3, [0, 0, 1, 1, 0])):
        ss.cells[cell] = SsCellCfg(configured=True, class_mask=1 << CELL_CLASSES[cell][0],
                                   num_candidates=counts)
    cfg.search_spaces[SET_CELLS] = ss
    for size_class, size, position in CELL_CLASSES:
        cls = cfg.size_classes[size_class]
        cls.payload_size, cls.rnti_mask = size, 0b1
        cls.cif_valid = position is not None
        cls.cif_position = position or 0
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def with_cif(cfg, occasion, send, value):
    """The send with its carrier indicator set to value, most significant bit first."""
    raw, payload, rnti = send
    cls = cfg.size_classes[occasion.candidates[raw].size_class]
    if value is not None:
        for bit in range(3):
            payload[cls.cif_position + bit] = value >> (2 - bit) & 1
    return raw, payload, rnti


# (tag, slot, cell mask, [(where, CIF value, mismatch by the specification)])
OCCASIONS = (
    (0xC1, 2, 0b1111, [(dict(cell=0, al=4, m=0), 2, False), (dict(cell=0, al=4, m=1), 3, True),
                       (dict(cell=2, al=4), 4, True), (dict(cell=3, al=4), None, None)]),
    (0xC2, 2, 0b0010, [(dict(cell=1, al=4, m=0), 2, False), (dict(cell=1, al=4, m=1), 0, True)]),
    (0xC3, 7, 0b0101, [(dict(cell=0, al=4, m=0), 0, False), (dict(cell=2, al=4), 5, False)]),
    (0xC4, 9, 0b1001, [(dict(cell=0, al=16), 7, True)]),
)


def build():
    sc = Scenario("cell_cif", seed=909)
    cfg = config()
    sc.start_committed(cfg)

    for tag, slot, cells, wanted in OCCASIONS:
        cmd = Command(tag=tag, slot=slot, coreset=1, search_space_mask=1 << SET_CELLS,
                      cell_mask=cells, llr_base=0 if tag & 1 else 200)
        occasion = describe(sc, cfg, cmd)
        sends = pick(sc, cfg, cmd, [(C_RNTI, where) for where, _, _ in wanted])
        for number, ((where, value, mismatch), send) in enumerate(zip(wanted, sends)):
            cand = occasion.candidates[send[0]]
            masked = [N_CI[c] for c in range(4) if cand.cell_mask >> c & 1]
            if value is not None and (value not in masked) != mismatch:
                raise AssertionError(f"occasion {tag:#x}: CIF {value} against n_CI {masked}")
            sends[number] = with_cif(cfg, occasion, send, value)
            sc.say(f"occasion {tag:#04x}: candidate {cand.raw_idx} of cells "
                   f"{cand.cell_mask:04b}, class {cand.size_class}, CIF {value}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()

    # Cross-check the CIF bits of the model's records against the specification
    records = [words for words, *_ in sc.segments[-1].records if words[0] & 0xFF == 1]
    for tag, _, _, wanted in OCCASIONS:
        seen = [(words[7] >> 20 & 1, words[7] >> 21 & 7, words[7] >> 24 & 1)
                for words in records if words[0] >> 8 & 0xFF == tag]
        expected = [(0, 0, 0) if value is None else (1, value, int(mismatch))
                    for _, value, mismatch in wanted]
        if sorted(seen) != sorted(expected):
            raise AssertionError(f"occasion {tag:#x}: model CIF bits {seen}, expected {expected}")
    sc.read(CNT_HITS)
    return sc
