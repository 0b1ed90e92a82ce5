# Eleven size classes in use in one occasion, each with a DCI found

from plw_vectors import (CNT_DECISIONS, CNT_HITS, Command, Config, CoresetCfg, FieldCfg,
                         RntiCfg, Scenario, SearchSpaceCfg)
from plw_model.block import check_config
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import describe, pick

C_RNTI = 0x3A77
SI_RNTI = 0xFFFF
SFI_RNTI = 0x0123
PS_RNTI = 0x0B0B

SET_COMMON = 0
SET_WAKE = 1
SET_CELLS = 2
CLASS_1_0 = 0
CLASS_2_0 = 3
CLASS_2_6 = 15

# 0_1 and 1_1 of each cell, with their payload sizes
CELL_CLASSES = ((1, 2), (4, 5), (8, 9), (12, 13))
CELL_SIZES = ((44, 59), (46, 71), (48, 83), (50, 95))


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=301, c_rnti=C_RNTI)
    cfg.wake.enable = True
    for cell, n_ci in ((1, 4), (2, 5), (3, 7)):
        cfg.cells[cell] = CellCfg(configured=True, n_ci=n_ci)
    cfg.coresets[2] = CoresetCfg(enable=True, num_groups=40, duration=2, bundle_size=6)
    sets = cfg.search_spaces
    sets[SET_COMMON] = SearchSpaceCfg(enable=True, coreset=2, common=True,
                                      class_mask=1 << CLASS_1_0 | 1 << CLASS_2_0,
                                      rnti_mask=0b0110, num_candidates=[0, 4, 2, 1, 0])
    sets[SET_WAKE] = SearchSpaceCfg(enable=True, coreset=2, common=True, wake_up=True,
                                    class_mask=1 << CLASS_2_6, rnti_mask=0b1000,
                                    num_candidates=[0, 0, 1, 1, 0])
    counts = [0, 2, 2, 1, 0]
    ss = SearchSpaceCfg(enable=True, coreset=2, common=False, rnti_mask=0b0001,
                        class_mask=1 << CELL_CLASSES[0][0] | 1 << CELL_CLASSES[0][1],
                        num_candidates=counts)
    for cell in (1, 2, 3):
        ss.cells[cell] = SsCellCfg(configured=True, num_candidates=counts,
                                   class_mask=1 << CELL_CLASSES[cell][0] |
                                   1 << CELL_CLASSES[cell][1])
    sets[SET_CELLS] = ss

    classes = cfg.size_classes
    classes[CLASS_1_0].payload_size, classes[CLASS_1_0].rnti_mask = 39, 0b0010
    classes[CLASS_2_0].payload_size, classes[CLASS_2_0].rnti_mask = 26, 0b0100
    classes[CLASS_2_6].payload_size, classes[CLASS_2_6].rnti_mask = 22, 0b1000
    classes[CLASS_2_6].wake_position, classes[CLASS_2_6].dormancy_bits = 7, 5
    for cell, (sizes, pair) in enumerate(zip(CELL_SIZES, CELL_CLASSES)):
        for size, size_class in zip(sizes, pair):
            classes[size_class].payload_size = size
            classes[size_class].rnti_mask = 0b0001
            classes[size_class].cif_valid = cell > 0
            classes[size_class].cif_position = 0

    # One field per class at an offset of its own, so that a record read with another
    # class's field table differs
    for size_class, cls in enumerate(classes):
        if cls.payload_size:
            cls.fields[size_class % 4] = FieldCfg(size_class % 7 + 1, 7)
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=SFI_RNTI)
    cfg.rntis[3] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


def wanted():
    sends = [(PS_RNTI, dict(ss=SET_WAKE, al=8)), (SI_RNTI, dict(ss=SET_COMMON, cls=CLASS_1_0)),
             (SFI_RNTI, dict(ss=SET_COMMON, cls=CLASS_2_0))]
    for cell, pair in enumerate(CELL_CLASSES):
        for size_class in pair:
            sends.append((C_RNTI, dict(ss=SET_CELLS, cell=cell, cls=size_class)))
    return sends


def build():
    sc = Scenario("size_classes_many", seed=1116)
    cfg = config()
    if check_config(cfg) != (0, 0):
        raise AssertionError(f"the configuration fails {check_config(cfg)}")
    sc.start_committed(cfg, ready_percent=100)

    for tag, slot, base in ((0x81, 5, 0), (0x82, 6, 480)):
        cmd = Command(tag=tag, slot=slot, coreset=2,
                      search_space_mask=1 << SET_COMMON | 1 << SET_WAKE | 1 << SET_CELLS,
                      cell_mask=0b1111, llr_base=base, wake_occasion=True, window_tag=tag,
                      window_last=True)
        describe(sc, cfg, cmd)
        sc.push(cmd, sc.image(cfg, cmd, pick(sc, cfg, cmd, wanted())))
    sc.sync()

    # Every class must have a DCI record from the model
    for tag in (0x81, 0x82):
        found = {words[0] >> 32 & 0xF for words, *_ in sc.segments[-1].records
                 if words[0] & 0xFF == 1 and words[0] >> 8 & 0xFF == tag}
        if len(found) != 11:
            raise AssertionError(f"occasion {tag:#x}: DCI records for classes {sorted(found)}")
    sc.say("eleven classes found in each occasion")
    sc.read(CNT_HITS)
    sc.read(CNT_DECISIONS)
    return sc
