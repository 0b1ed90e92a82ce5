# Candidates of two cells on one CCE set with equal payload sizes in different classes

from plw_vectors import (CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe

C_RNTI = 0x4C21
MCS_C_RNTI = 0x5111
SFI_RNTI = 0x0F0F
PS_RNTI = 0x0A0A

# Sets and classes
SET_WAKE = 0        # format 2_6, CORESET 1
SET_CELLS = 1       # UE-specific, cells 0 to 2, CORESET 0
SET_ALL = 2         # UE-specific, cells 0 to 3, AL16 only, CORESET 0
SET_SFI = 4         # format 2_0, CORESET 1
CLASS_CELL0 = 1     # 1_1 of cell 0
CLASS_CELL1 = 5     # 1_1 of cell 1, the same size
CLASS_CELL2 = 9     # 0_1 of cell 2, another size
CLASS_CELL2_1_1 = 10  # 1_1 of cell 2
CLASS_CELL3 = 13    # 1_1 of cell 3
CLASS_SFI = 2
CLASS_WAKE = 3
SIZE_1_1 = 70
SIZE_0_1 = 66
SIZE_COMMON = 30


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=88, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.cells[1] = CellCfg(configured=True, n_ci=2)
    cfg.cells[2] = CellCfg(configured=True, n_ci=4)
    cfg.cells[3] = CellCfg(configured=True, n_ci=6)

    # Sixteen CCEs, so that every AL16 candidate starts at CCE 0
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    sets = cfg.search_spaces
    sets[SET_CELLS] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                     class_mask=1 << CLASS_CELL0, rnti_mask=0b0011,
                                     num_candidates=[0, 0, 2, 0, 1])
    sets[SET_CELLS].cells[1] = SsCellCfg(configured=True, class_mask=1 << CLASS_CELL1,
                                         num_candidates=[0, 0, 2, 0, 1])
    sets[SET_CELLS].cells[2] = SsCellCfg(configured=True, class_mask=1 << CLASS_CELL2,
                                         num_candidates=[0, 0, 1, 0, 1])
    sets[SET_ALL] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                   class_mask=1 << CLASS_CELL0, rnti_mask=0b0001,
                                   num_candidates=[0, 0, 0, 0, 1])
    for entry, size_class in ((1, CLASS_CELL1), (2, CLASS_CELL2_1_1), (3, CLASS_CELL3)):
        sets[SET_ALL].cells[entry] = SsCellCfg(configured=True, class_mask=1 << size_class,
                                               num_candidates=[0, 0, 0, 0, 1])
    sets[SET_WAKE] = SearchSpaceCfg(enable=True, coreset=1, common=True, wake_up=True,
                                    class_mask=1 << CLASS_WAKE, rnti_mask=0b1000,
                                    num_candidates=[0, 0, 1, 1, 0])
    sets[SET_SFI] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                   class_mask=1 << CLASS_SFI, rnti_mask=0b0100,
                                   num_candidates=[0, 0, 1, 1, 0])
    classes = cfg.size_classes
    classes[CLASS_CELL0].payload_size, classes[CLASS_CELL0].rnti_mask = SIZE_1_1, 0b0001
    classes[CLASS_CELL1].payload_size, classes[CLASS_CELL1].rnti_mask = SIZE_1_1, 0b0011
    classes[CLASS_CELL2].payload_size, classes[CLASS_CELL2].rnti_mask = SIZE_0_1, 0b0001
    classes[CLASS_CELL2_1_1].payload_size, classes[CLASS_CELL2_1_1].rnti_mask = SIZE_1_1, 0b0001
    classes[CLASS_CELL3].payload_size, classes[CLASS_CELL3].rnti_mask = SIZE_1_1, 0b0001
    classes[CLASS_SFI].payload_size, classes[CLASS_SFI].rnti_mask = SIZE_COMMON, 0b0100
    classes[CLASS_WAKE].payload_size, classes[CLASS_WAKE].rnti_mask = SIZE_COMMON, 0b1000
    classes[CLASS_WAKE].wake_position, classes[CLASS_WAKE].dormancy_bits = 4, 3
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=MCS_C_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=SFI_RNTI)
    cfg.rntis[3] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


def merged_into(occasion, cand):
    """The decode that absorbed a duplicate, checked against the specification's key."""
    if cand.kind != candidates.DUPLICATE:
        raise AssertionError(f"candidate {cand.raw_idx} of cell {cand.cell} is {cand.kind}")
    owner = occasion.candidates[cand.dup_of]
    if (owner.first_cce, owner.level, owner.payload_size) != \
            (cand.first_cce, cand.level, cand.payload_size) or owner.raw_idx > cand.raw_idx:
        raise AssertionError(f"candidate {cand.raw_idx} merged into {owner.raw_idx}")
    return owner


def send_on(sc, cfg, cand, rnti):
    return cand.raw_idx, sc.payload(cfg.size_classes[cand.size_class].payload_size), rnti


def build():
    sc = Scenario("cell_duplicates", seed=303)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)

    sc.say("cells 0 and 1 share every CCE set, one AL16 DCI for cell 1")
    cmd = Command(tag=0x31, slot=3, coreset=0, search_space_mask=1 << SET_CELLS,
                  cell_mask=0b0111, llr_base=0)
    occasion = describe(sc, cfg, cmd)
    for cand in occasion.candidates:
        if cand.cell == 1:
            owner = merged_into(occasion, cand)
            if owner.cell != 0 or owner.size_class != CLASS_CELL0:
                raise AssertionError(f"candidate {cand.raw_idx} absorbed by {owner}")
    shared = decodes(occasion, cell=0, al=16)[0]
    if shared.cell_mask != 0b0011 or len(decodes(occasion, al=16)) != 2:
        raise AssertionError(f"AL16 decodes {decodes(occasion, al=16)}")
    sc.push(cmd, sc.image(cfg, cmd, [send_on(sc, cfg, shared, MCS_C_RNTI)]))

    sc.say("an AL4 DCI for cell 1 on the second candidate of cell 0, and one for cell 2")
    cmd = Command(tag=0x32, slot=8, coreset=0, search_space_mask=1 << SET_CELLS,
                  cell_mask=0b0111, llr_base=300)
    occasion = describe(sc, cfg, cmd)
    shared = decodes(occasion, cell=0, al=4, m=1)[0]
    other = decodes(occasion, cell=2, al=4)[0]
    if shared.cell_mask != 0b0011 or other.first_cce == shared.first_cce:
        raise AssertionError(f"AL4 decodes {shared} {other}")
    sc.push(cmd, sc.image(cfg, cmd, [send_on(sc, cfg, shared, C_RNTI),
                                     send_on(sc, cfg, other, C_RNTI)]))

    sc.say("cell 1 alone, whose candidates are its own again")
    cmd = Command(tag=0x33, slot=3, coreset=0, search_space_mask=1 << SET_CELLS,
                  cell_mask=0b0010, llr_base=0)
    occasion = describe(sc, cfg, cmd)
    own = decodes(occasion, cell=1, al=16)[0]
    if own.size_class != CLASS_CELL1 or own.cell_mask != 0b0010:
        raise AssertionError(f"AL16 decode of cell 1 alone {own}")
    sc.push(cmd, sc.image(cfg, cmd, [send_on(sc, cfg, own, MCS_C_RNTI)]))
    sc.sync()

    sc.say("AL16 candidates of three and then four cells on CCE 0, decoded once each time")
    for tag, cell_mask in ((0x36, 0b0111), (0x37, 0b1111)):
        cmd = Command(tag=tag, slot=5, coreset=0, search_space_mask=1 << SET_ALL,
                      cell_mask=cell_mask, llr_base=900)
        occasion = describe(sc, cfg, cmd)
        for cand in occasion.candidates:
            if cand.cell != 0 and merged_into(occasion, cand).cell != 0:
                raise AssertionError(f"candidate {cand.raw_idx} of cell {cand.cell} not merged")
        shared = decodes(occasion, al=16)
        if len(shared) != 1 or shared[0].cell_mask != cell_mask or \
                shared[0].size_class != CLASS_CELL0:
            raise AssertionError(f"AL16 decodes of cells {cell_mask:#06b}: {shared}")
        sc.push(cmd, sc.image(cfg, cmd, [send_on(sc, cfg, shared[0], C_RNTI)]))
    sc.sync()

    sc.say("2_0 and 2_6 of one size on one CCE set: apart in a wake-up occasion")
    for tag, wake in ((0x34, True), (0x35, False)):
        cmd = Command(tag=tag, slot=4, coreset=1, search_space_mask=1 << SET_WAKE | 1 << SET_SFI,
                      llr_base=600, wake_occasion=wake, window_tag=7, window_last=wake)
        occasion = describe(sc, cfg, cmd)
        sfi = [cand for cand in occasion.candidates if cand.ss_idx == SET_SFI and cand.level == 8]
        if (sfi[0].kind == candidates.DUPLICATE) == wake:
            raise AssertionError(f"AL8 2_0 candidate {sfi[0]} in a wake-up occasion {wake}")
        target = sfi[0] if wake else occasion.candidates[sfi[0].dup_of]
        sc.push(cmd, sc.image(cfg, cmd, [send_on(sc, cfg, target, SFI_RNTI)]))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
