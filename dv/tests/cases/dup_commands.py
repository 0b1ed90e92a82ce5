# Candidates of two commands over one LLR region that would merge in one command

from plw_vectors import (CNT_HITS, CNT_TRIALS, LLR_RELEASE, Command, Config, CoresetCfg,
                         RntiCfg, Scenario, SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe

C_RNTI = 0x3A17
MCS_C_RNTI = 0x4E02
SI_RNTI = 0xFFFF
P_RNTI = 0xFFFE

# Sets and classes
SET_CELLS = 1       # UE-specific, cells 0 and 1, CORESET 0
SET_SI = 3          # common, SI only, CORESET 1
SET_PAGING = 4      # common, SI and paging, CORESET 1
CLASS_CELL0 = 1     # 1_1 of cell 0, C-RNTI only
CLASS_CELL1 = 5     # 1_1 of cell 1, the same size, C-RNTI and MCS-C-RNTI
CLASS_COMMON = 0
SIZE_1_1 = 70
SIZE_COMMON = 41

# RNTI table entries
RNTI_C, RNTI_MCS, RNTI_SI, RNTI_P = 0, 1, 2, 3


def config():
    """Two cells whose AL4 candidates land on the same CCE sets, and two common sets with
    the same candidates."""
    cfg = Config(numerology=0, list_size=4, cell_id=301, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=2)

    # Sixteen CCEs, so that n_CI = 2 swaps the two AL4 candidates of each cell
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    sets = cfg.search_spaces
    sets[SET_CELLS] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                     class_mask=1 << CLASS_CELL0,
                                     rnti_mask=1 << RNTI_C | 1 << RNTI_MCS,
                                     num_candidates=[0, 0, 2, 0, 0])
    sets[SET_CELLS].cells[1] = SsCellCfg(configured=True, class_mask=1 << CLASS_CELL1,
                                         num_candidates=[0, 0, 2, 0, 0])
    sets[SET_SI] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                  class_mask=1 << CLASS_COMMON, rnti_mask=1 << RNTI_SI,
                                  num_candidates=[0, 0, 2, 0, 0])
    sets[SET_PAGING] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                      class_mask=1 << CLASS_COMMON,
                                      rnti_mask=1 << RNTI_SI | 1 << RNTI_P,
                                      num_candidates=[0, 0, 2, 0, 0])
    classes = cfg.size_classes
    classes[CLASS_CELL0].payload_size, classes[CLASS_CELL0].rnti_mask = SIZE_1_1, 1 << RNTI_C
    classes[CLASS_CELL1].payload_size = SIZE_1_1
    classes[CLASS_CELL1].rnti_mask = 1 << RNTI_C | 1 << RNTI_MCS
    classes[CLASS_COMMON].payload_size = SIZE_COMMON
    classes[CLASS_COMMON].rnti_mask = 1 << RNTI_SI | 1 << RNTI_P
    cfg.rntis[RNTI_C] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[RNTI_MCS] = RntiCfg(enable=True, value=MCS_C_RNTI)
    cfg.rntis[RNTI_SI] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[RNTI_P] = RntiCfg(enable=True, value=P_RNTI)
    return cfg


def send_on(sc, cfg, cand, rnti):
    return cand.raw_idx, sc.payload(cfg.size_classes[cand.size_class].payload_size), rnti


def spans(occasion):
    return sorted((cand.first_cce, cand.level) for cand in decodes(occasion))


def merged(cfg, whole, parts):
    """Check that the candidates of parts merge in whole and stay apart in each part."""
    occasion = candidates.generate(cfg, whole)
    kinds = [cand.kind for cand in occasion.candidates]
    if kinds.count(candidates.DUPLICATE) != len(kinds) // 2:
        raise AssertionError(f"occasion {whole.tag:#04x} in one command: {kinds}")
    for part in parts:
        alone = candidates.generate(cfg, part)
        if any(cand.kind != candidates.NORMAL for cand in alone.candidates) or \
                spans(alone) != spans(occasion):
            raise AssertionError(f"command {part.tag:#04x}: {alone.candidates}")
    return occasion


def build():
    sc = Scenario("dup_commands", seed=611)
    cfg = config()
    sc.start_committed(cfg)

    def cells_command(tag, cell_mask, base):
        return Command(tag=tag, slot=6, coreset=0, search_space_mask=1 << SET_CELLS,
                       cell_mask=cell_mask, llr_base=base)

    sc.say("cells 0 and 1 in one command: two decodes, each for both cells")
    whole = cells_command(0x51, 0b11, 0)
    merged(cfg, whole, [cells_command(0x52, 0b01, 0), cells_command(0x53, 0b10, 0)])
    describe(sc, cfg, whole)
    first, second = decodes(candidates.generate(cfg, whole))
    sc.push(whole, sc.image(cfg, whole, [send_on(sc, cfg, first, C_RNTI),
                                         send_on(sc, cfg, second, MCS_C_RNTI)]))

    sc.say("cell 0, then cell 1, over one LLR region: two decodes each")
    by_cell = [cells_command(0x52, 0b01, 300), cells_command(0x53, 0b10, 300)]
    for cmd in by_cell:
        describe(sc, cfg, cmd)
    first, second = decodes(candidates.generate(cfg, by_cell[0]))
    image = sc.image(cfg, by_cell[0], [send_on(sc, cfg, first, C_RNTI),
                                       send_on(sc, cfg, second, MCS_C_RNTI)])
    sc.push(by_cell[0], image, share=2)
    sc.push(by_cell[1])
    sc.sync()
    sc.read(LLR_RELEASE)

    def common_command(tag, set_mask, base):
        return Command(tag=tag, slot=2, coreset=1, search_space_mask=set_mask, llr_base=base)

    sc.say("SI and paging sets in one command: two decodes, each for both sets")
    whole = common_command(0x54, 1 << SET_SI | 1 << SET_PAGING, 600)
    merged(cfg, whole, [common_command(0x55, 1 << SET_SI, 600),
                        common_command(0x56, 1 << SET_PAGING, 600)])
    describe(sc, cfg, whole)
    first, second = decodes(candidates.generate(cfg, whole))
    sc.push(whole, sc.image(cfg, whole, [send_on(sc, cfg, first, SI_RNTI),
                                         send_on(sc, cfg, second, P_RNTI)]))

    sc.say("the SI set, then the paging set, over one LLR region: two decodes each")
    by_set = [common_command(0x55, 1 << SET_SI, 800),
              common_command(0x56, 1 << SET_PAGING, 800)]
    for cmd in by_set:
        describe(sc, cfg, cmd)
    first, second = decodes(candidates.generate(cfg, by_set[0]))
    image = sc.image(cfg, by_set[0], [send_on(sc, cfg, first, SI_RNTI),
                                      send_on(sc, cfg, second, P_RNTI)])
    sc.push(by_set[0], image, share=2)
    sc.push(by_set[1])
    sc.sync()
    sc.read(LLR_RELEASE)

    sc.say("the same command twice in a row over one LLR region")
    twice = [cells_command(0x57, 0b11, 0), cells_command(0x58, 0b11, 0)]
    describe(sc, cfg, twice[0])
    first, second = decodes(candidates.generate(cfg, twice[0]))
    image = sc.image(cfg, twice[0], [send_on(sc, cfg, first, MCS_C_RNTI),
                                     send_on(sc, cfg, second, C_RNTI)])
    sc.push(twice[0], image, share=2)
    sc.push(twice[1])
    sc.sync()
    sc.read(LLR_RELEASE)
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
