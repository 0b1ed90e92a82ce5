# Carrier indicators at the ends of the payload and across the 64-bit words of the record

from plw_vectors import (CNT_HITS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick

C_RNTI = 0x7C1F
SET_CELLS = 7
N_CI = (0, 1, 2, 3)

# Class, payload size and CIF position of each cell: the last three bits of the largest
# payload, bits 126 to 128 and 62 to 64 across a word of the record, the last three bits of a
# payload that ends in its second word, and bit 0
CELL_CLASSES = ((0, 140, 137), (6, 139, 126), (9, 70, 62), (15, 66, 63))
FIRST_BIT_CLASS = (3, 12, 0)


def config():
    cfg = Config(numerology=0, list_size=2, cell_id=802, c_rnti=C_RNTI)
    for cell in (1, 2, 3):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=N_CI[cell])
    cfg.coresets[2] = CoresetCfg(enable=True, num_groups=32, duration=1, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=2, common=False,
                        class_mask=1 << CELL_CLASSES[0][0] | 1 << FIRST_BIT_CLASS[0],
                        rnti_mask=0b1, num_candidates=[0, 0, 0, 1, 0])
    for cell in (1, 2, 3):
        ss.cells[cell] = SsCellCfg(configured=True, class_mask=1 << CELL_CLASSES[cell][0],
                                   num_candidates=[0, 0, 0, 1, 0])
    cfg.search_spaces[SET_CELLS] = ss
    for size_class, size, position in CELL_CLASSES + (FIRST_BIT_CLASS,):
        cls = cfg.size_classes[size_class]
        cls.payload_size, cls.rnti_mask = size, 0b1
        cls.cif_valid, cls.cif_position = True, position
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


# (tag, slot, cell mask, [(cell, class, CIF value)])
OCCASIONS = (
    (0xD1, 1, 0b1111, [(0, 0, 5), (1, 6, 1), (2, 9, 6), (3, 15, 3)]),
    (0xD2, 4, 0b1111, [(0, 0, 0), (1, 6, 7), (2, 9, 2), (3, 15, 4)]),
    (0xD3, 6, 0b0001, [(0, 3, 0)]),
    (0xD4, 8, 0b0001, [(0, 3, 6)]),
)


def build():
    sc = Scenario("cell_cif_positions", seed=2424)
    cfg = config()
    sc.start_committed(cfg)

    plan = {}
    for tag, slot, cells, wanted in OCCASIONS:
        cmd = Command(tag=tag, slot=slot, coreset=2, search_space_mask=1 << SET_CELLS,
                      cell_mask=cells, llr_base=0 if tag & 1 else 300)
        occasion = describe(sc, cfg, cmd)
        sends = pick(sc, cfg, cmd, [(C_RNTI, dict(cell=c, cls=k)) for c, k, _ in wanted])
        plan[tag] = []
        for number, ((cell, size_class, value), (raw, payload, rnti)) in enumerate(
                zip(wanted, sends)):
            position = cfg.size_classes[size_class].cif_position
            for bit in range(3):
                payload[position + bit] = value >> (2 - bit) & 1
            cand = occasion.candidates[raw]
            if cand.cell_mask != 1 << cell:
                raise AssertionError(f"occasion {tag:#x}: candidate {raw} of cells "
                                     f"{cand.cell_mask:04b}")
            plan[tag].append((1, value, int(value != N_CI[cell])))
            sc.say(f"occasion {tag:#04x}: cell {cell}, class {size_class}, CIF {value} at bit "
                   f"{position}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()

    # Check the CIF bits of the model's records against the specification
    for tag, bits in plan.items():
        hits = [r.words for r in sc.model.block.records if r.tag == tag and r.kind == "DCI"]
        seen = sorted((w[7] >> 20 & 1, w[7] >> 21 & 7, w[7] >> 24 & 1) for w in hits)
        if seen != sorted(bits):
            raise AssertionError(f"occasion {tag:#x}: model CIF bits {seen}, expected {bits}")
    sc.read(CNT_HITS)
    return sc
