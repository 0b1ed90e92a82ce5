# Command check of the cell mask, its place in the check order and the limits over cells

from plw_vectors import (CNT_OCCASIONS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg, candidates, summary_words)
from plw_model.block import check_config
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick

C_RNTI = 0x1D2E
SI_RNTI = 0xFFFF

# Command error codes
CORESET_DISABLED = 1
SET_NOT_ON_CORESET = 2
FOOTPRINT = 3
SLOT_RANGE = 4
EMPTY_MASK = 5
RAW_LIMIT = 6
CANDIDATE_LIMIT = 7
CELL_MASK = 8

SET_COMMON = 0b0001   # 6 candidates on CORESET 0
SET_CELLS = 0b0010    # 32 candidates per cell on CORESET 0, cells 0 to 2
SET_OTHER = 0b0100    # on CORESET 1
SET_OFF = 0b1000      # disabled
BAD_BASE = 500        # 500 + 2 x 304 beats is past the buffer
BAD_SLOT = 20


def config(cell3=False, cells=None):
    """Cells 1 and 2 configured, and cell 3 with cell3; cells names the configured entries
    above 0 instead."""
    if cells is None:
        cells = (1, 2, 3) if cell3 else (1, 2)
    cfg = Config(numerology=1, list_size=1, cell_id=402, c_rnti=C_RNTI)
    for cell, n_ci in ((1, 1), (2, 2), (3, 6)):
        cfg.cells[cell] = CellCfg(configured=cell in cells, n_ci=n_ci)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=4, duration=1, bundle_size=6)
    sets = cfg.search_spaces
    sets[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=1 << 0,
                             rnti_mask=0b10, num_candidates=[0, 2, 2, 1, 1])
    sets[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 1,
                             rnti_mask=0b01, num_candidates=[8, 8, 8, 8, 0])
    for cell, size_class in ((1, 6), (2, 11)):
        if cell in cells:
            sets[1].cells[cell] = SsCellCfg(configured=True, class_mask=1 << size_class,
                                            num_candidates=[8, 8, 8, 8, 0])
    if 3 in cells:
        sets[1].cells[3] = SsCellCfg(configured=True, class_mask=1 << 6,
                                     num_candidates=[0, 0, 2, 2, 0])
    sets[2] = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=1 << 1,
                             rnti_mask=0b01, num_candidates=[0, 1, 1, 0, 0])
    sets[3] = SearchSpaceCfg(enable=False, coreset=0, common=False, class_mask=1 << 1,
                             rnti_mask=0b01, num_candidates=[0, 1, 0, 0, 0])
    for size_class, size in ((0, 30), (1, 40), (6, 50), (11, 60)):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b10 if size_class == 0 else 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


# (name, slot, CORESET, set mask, cell mask, LLR base, first failing check by the specification)
COMMANDS = (
    ("empty cell mask", 1, 0, SET_COMMON | SET_CELLS, 0b0000, 0, CELL_MASK),
    ("cell mask with the unconfigured cell 3", 1, 0, SET_CELLS, 0b1001, 0, CELL_MASK),
    ("cell mask of the unconfigured cell 3 alone", 1, 0, SET_CELLS, 0b1000, 0, CELL_MASK),
    ("every cell", 1, 0, SET_CELLS, 0b1111, 0, CELL_MASK),
    ("empty cell mask with an empty set mask", 1, 0, 0, 0b0000, 0, EMPTY_MASK),
    ("empty cell mask with a slot out of range", BAD_SLOT, 0, SET_CELLS, 0b0000, 0, SLOT_RANGE),
    ("empty cell mask on CORESET 3", 1, 3, SET_CELLS, 0b0000, 0, CORESET_DISABLED),
    ("cell 3 with a set of CORESET 1", 1, 0, SET_CELLS | SET_OTHER, 0b1000, 0, CELL_MASK),
    ("cell 3 with a disabled set", 1, 0, SET_OFF, 0b1001, 0, CELL_MASK),
    ("cell 3 past the buffer", 1, 0, SET_CELLS, 0b1000, BAD_BASE, CELL_MASK),
    ("cell 3 over the raw limit", 1, 0, SET_COMMON | SET_CELLS, 0b1111, 0, CELL_MASK),
    ("cell 1 with a disabled set past the buffer", 1, 0, SET_OFF, 0b0010, BAD_BASE,
     SET_NOT_ON_CORESET),
    ("three cells past the buffer over the raw limit", 1, 0, SET_COMMON | SET_CELLS, 0b0111,
     BAD_BASE, FOOTPRINT),
    ("three cells over the raw limit", 1, 0, SET_COMMON | SET_CELLS, 0b0111, 0, RAW_LIMIT),
    ("two cells over the decode limit", 1, 0, SET_COMMON | SET_CELLS, 0b0011, 0,
     CANDIDATE_LIMIT),
    ("three cells at 96 candidates over the decode limit", 1, 0, SET_CELLS, 0b0111, 0,
     CANDIDATE_LIMIT),
)

# Commands that pass, with their sends: (name, slot, set mask, cell mask, LLR base, sends)
PASSING = (
    ("cells 1 and 2 at 64 decodes", 5, SET_CELLS, 0b0110, 0,
     [(C_RNTI, dict(cell=1, al=8)), (C_RNTI, dict(cell=2, al=4))]),
    ("cell 1 alone on the common set", 6, SET_COMMON, 0b0010, 200, []),
    ("cell 2 alone with the common set, last slot, buffer end", 19, SET_COMMON | SET_CELLS,
     0b0100, 1024 - 608, [(C_RNTI, dict(cell=2, al=8)), (C_RNTI, dict(cell=2, al=2))]),
)


def expect_error(name, cfg, cmd, code):
    occasion = candidates.generate(cfg, cmd)
    if occasion.error != code:
        raise AssertionError(f"{name}: model code {occasion.error}, specification {code}")


def build():
    sc = Scenario("command_checks_cells", seed=183)
    cfg = config()
    sc.start_committed(cfg)

    sc.say("commands that fail several checks report the first")
    tags = {}
    for number, (name, slot, coreset, mask, cells, base, code) in enumerate(COMMANDS):
        cmd = Command(tag=0x20 + number, slot=slot, coreset=coreset, search_space_mask=mask,
                      cell_mask=cells, llr_base=base)
        expect_error(name, cfg, cmd, code)
        sc.say(f"tag {cmd.tag:#04x}: {name}, code {code}")
        sc.room()
        sc.push(cmd)
        tags[cmd.tag] = (slot, cells, code)

    sc.say("commands that pass the checks")
    for number, (name, slot, mask, cells, base, wanted) in enumerate(PASSING):
        cmd = Command(tag=0x40 + number, slot=slot, coreset=0, search_space_mask=mask,
                      cell_mask=cells, llr_base=base)
        expect_error(name, cfg, cmd, 0)
        describe(sc, cfg, cmd)
        sc.room()
        sc.push(cmd, sc.image(cfg, cmd, pick(sc, cfg, cmd, wanted)))
    sc.sync()

    # Cross-check the error summaries against the record layout
    records = [words for words, *_ in sc.segments[-1].records]
    for tag, (slot, cells, code) in tags.items():
        expected = summary_words(tag, status=1, error=code, epoch=1, slot=slot, cell_mask=cells)
        if expected not in records:
            raise AssertionError(f"tag {tag:#x}: no summary {expected} from the model")
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)

    sc.say("a command with cell 3 before and after a commit that configures it")
    cmd = Command(tag=0x60, slot=2, coreset=0, search_space_mask=SET_CELLS, cell_mask=0b1001,
                  llr_base=0)
    expect_error("cell 3 before the commit", cfg, cmd, CELL_MASK)
    sc.push(cmd)
    with_cell3 = config(cell3=True)
    sc.configure(with_cell3, previous=cfg)
    cmd = Command(tag=0x61, slot=2, coreset=0, search_space_mask=SET_CELLS | SET_COMMON,
                  cell_mask=0b1001, llr_base=0)
    expect_error("cell 3 after the commit", with_cell3, cmd, 0)
    describe(sc, with_cell3, cmd)
    sc.push(cmd, sc.image(with_cell3, cmd, pick(sc, with_cell3, cmd,
                                                [(C_RNTI, dict(cell=3, al=8)),
                                                 (C_RNTI, dict(ss=1, cell=0, al=4))])))
    sc.sync()

    sc.say("a cell mask that names entry 1, 2 or 3 while that entry alone is unconfigured")
    previous = with_cell3
    for number, missing in enumerate((1, 2, 3)):
        without = config(cells=tuple(c for c in (1, 2, 3) if c != missing))
        if check_config(without) != (0, 0):
            raise AssertionError(f"cells without {missing}: commit refused with "
                                 f"{check_config(without)}")
        sc.configure(without, previous=previous)
        for offset, cells in enumerate((1 << missing, 1 | 1 << missing)):
            cmd = Command(tag=0x70 + 2 * number + offset, slot=3, coreset=0,
                          search_space_mask=SET_CELLS, cell_mask=cells, llr_base=0)
            expect_error(f"cell mask {cells:#06b} without entry {missing}", without, cmd, CELL_MASK)
            sc.say(f"tag {cmd.tag:#04x}: cell mask {cells:#06b} with entry {missing} "
                   f"unconfigured, code {CELL_MASK}")
            sc.push(cmd)
        previous = without
    sc.sync()
    sc.read(CNT_OCCASIONS)
    return sc
