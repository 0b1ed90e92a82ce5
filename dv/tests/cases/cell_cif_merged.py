# Carrier indicator of a merged decode, read by the class that the decode keeps

from plw_vectors import (CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe

C_RNTI = 0x6C1D
SET_CELLS = 3
SIZE = 48
N_CI = (0, 3, 5, 6)

# Class and CIF position (None: no CIF) of each cell, all of one payload size. Every cell's
# AL16 candidate starts at CCE 0 of a 16-CCE CORESET, so the cells of a command merge into the
# decode of the lowest cell in the mask, which keeps that cell's class.
CELL_CLASSES = ((0, None), (5, 7), (9, None), (13, 30))


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=733, c_rnti=C_RNTI)
    for cell in (1, 2, 3):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=N_CI[cell])
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << CELL_CLASSES[0][0],
                        rnti_mask=0b1, num_candidates=[0, 0, 0, 0, 1])
    for cell in (1, 2, 3):
        ss.cells[cell] = SsCellCfg(configured=True, class_mask=1 << CELL_CLASSES[cell][0],
                                   num_candidates=[0, 0, 0, 0, 1])
    cfg.search_spaces[SET_CELLS] = ss
    for size_class, position in CELL_CLASSES:
        cls = cfg.size_classes[size_class]
        cls.payload_size, cls.rnti_mask = SIZE, 0b1
        cls.cif_valid = position is not None
        cls.cif_position = position or 0
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def expected(mask, values):
    """(CIF_VALID, CIF, mismatch) of the record by the specification: the class of the lowest
    cell of the mask, its CIF position, and n_CI over every cell of the mask."""
    owner = min(c for c in range(4) if mask >> c & 1)
    position = CELL_CLASSES[owner][1]
    if position is None:
        return 0, 0, 0
    cif = values[position]
    return 1, cif, int(all(N_CI[c] != cif for c in range(4) if mask >> c & 1))


# (tag, cell mask, 3-bit values written at CIF positions 7 and 30). The value at the position
# that the kept class does not use differs, so that a block reading the other class shows it.
OCCASIONS = (
    (0xE1, 0b0011, {7: N_CI[1], 30: 2}),       # kept class without CIF, later class with one
    (0xE2, 0b0110, {7: N_CI[2], 30: 1}),       # kept class with CIF, later class without
    (0xE3, 0b1010, {7: N_CI[3], 30: 4}),       # both with CIF at other positions
    (0xE4, 0b1100, {7: 7, 30: N_CI[3]}),       # kept class without CIF, later class with one
    (0xE5, 0b0111, {7: 0, 30: 6}),             # kept class without CIF, two later classes
    (0xE6, 0b1110, {7: N_CI[3], 30: 7}),       # CIF of a cell that only a duplicate brings
    (0xE7, 0b0010, {7: 2, 30: N_CI[1]}),       # cell 1 alone, a CIF of no cell
)


def build():
    sc = Scenario("cell_cif_merged", seed=1919)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)

    plan = {}
    for number, (tag, mask, values) in enumerate(OCCASIONS):
        cmd = Command(tag=tag, slot=number + 1, coreset=0, search_space_mask=1 << SET_CELLS,
                      cell_mask=mask, llr_base=200 * (number % 4))
        occasion = describe(sc, cfg, cmd)
        merged = decodes(occasion)
        owner = min(c for c in range(4) if mask >> c & 1)
        if (len(merged) != 1 or merged[0].cell != owner or merged[0].cell_mask != mask
                or merged[0].size_class != CELL_CLASSES[owner][0]):
            raise AssertionError(f"occasion {tag:#x} decodes {merged}")
        payload = sc.payload(SIZE)
        for position, value in values.items():
            for bit in range(3):
                payload[position + bit] = value >> (2 - bit) & 1
        plan[tag] = expected(mask, values)
        sc.say(f"occasion {tag:#04x}: cells {mask:04b} on one decode of class "
               f"{merged[0].size_class}, record CIF bits {plan[tag]}")
        sc.push(cmd, sc.image(cfg, cmd, [(merged[0].raw_idx, payload, C_RNTI)]))
    sc.sync()

    # Check the CIF bits of the model's records against the specification
    for tag, bits in plan.items():
        hits = [r.words for r in sc.model.block.records if r.tag == tag and r.kind == "DCI"]
        seen = [(w[7] >> 20 & 1, w[7] >> 21 & 7, w[7] >> 24 & 1) for w in hits]
        if seen != [bits]:
            raise AssertionError(f"occasion {tag:#x}: model CIF bits {seen}, expected {bits}")
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
