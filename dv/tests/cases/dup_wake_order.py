# A duplicate merges into the first earlier decode that the wake-up rule allows

from plw_vectors import (CNT_DECISIONS, CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg,
                         RntiCfg, Scenario, SearchSpaceCfg, candidates)

PS_RNTI = 0x0B5E
SFI_RNTI = 0x0F0E
TPC_RNTI = 0x0D0C
SIZE = 30

# Sets in raw order on one CCE set: 2_0 on class 0, 2_6 on class 1, and a normal set on class
# 1 (2_3, whose RNTI class 1 also carries). The third merges into the first, which has another
# class, because neither is a wake-up candidate, and not into the second, which has its class.
SET_SFI = 0
SET_WAKE = 1
SET_TPC = 2
CLASS_SFI = 0
CLASS_WAKE = 1
RNTI_SFI = 0
RNTI_PS = 1
RNTI_TPC = 2


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=57, c_rnti=0x1111)
    cfg.wake.enable = True
    cfg.wake.default_wake = True
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=2, bundle_size=6)
    sets = cfg.search_spaces
    sets[SET_SFI] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                   class_mask=1 << CLASS_SFI, rnti_mask=1 << RNTI_SFI,
                                   num_candidates=[0, 0, 0, 1, 0])
    sets[SET_WAKE] = SearchSpaceCfg(enable=True, coreset=1, common=True, wake_up=True,
                                    class_mask=1 << CLASS_WAKE, rnti_mask=1 << RNTI_PS,
                                    num_candidates=[0, 0, 0, 1, 0])
    sets[SET_TPC] = SearchSpaceCfg(enable=True, coreset=1, common=True,
                                   class_mask=1 << CLASS_WAKE, rnti_mask=1 << RNTI_TPC,
                                   num_candidates=[0, 0, 0, 1, 0])
    classes = cfg.size_classes
    classes[CLASS_SFI].payload_size, classes[CLASS_SFI].rnti_mask = SIZE, 1 << RNTI_SFI
    classes[CLASS_WAKE].payload_size = SIZE
    classes[CLASS_WAKE].rnti_mask = 1 << RNTI_PS | 1 << RNTI_TPC
    classes[CLASS_WAKE].wake_position, classes[CLASS_WAKE].dormancy_bits = 3, 4
    cfg.rntis[RNTI_SFI] = RntiCfg(enable=True, value=SFI_RNTI)
    cfg.rntis[RNTI_PS] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    cfg.rntis[RNTI_TPC] = RntiCfg(enable=True, value=TPC_RNTI)
    return cfg


def checked(cfg, cmd):
    """The occasion, checked against the duplicate rule of the specification."""
    occasion = candidates.generate(cfg, cmd)
    sfi, wake, tpc = occasion.candidates
    wake_mode = cmd.wake_occasion
    if not (sfi.first_cce, sfi.level) == (wake.first_cce, wake.level) == (tpc.first_cce,
                                                                            tpc.level):
        raise AssertionError(f"occasion {cmd.tag:#x}: the three candidates are not on one CCE set")
    if wake_mode:
        good = (sfi.kind == wake.kind == candidates.NORMAL and tpc.dup_of == sfi.raw_idx
                and wake.wake and not sfi.wake and sfi.ss_mask == 0b101)
    else:
        good = wake.dup_of == sfi.raw_idx and tpc.dup_of == sfi.raw_idx and sfi.ss_mask == 0b111
    if not good:
        raise AssertionError(f"occasion {cmd.tag:#x}: {occasion.candidates}")
    return occasion


def build():
    sc = Scenario("dup_wake_order", seed=4141)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)

    # (tag, wake-up occasion, RNTI of the DCI sent on the CCE set)
    plan = ((0x81, True, TPC_RNTI), (0x82, True, PS_RNTI), (0x83, True, SFI_RNTI),
            (0x84, False, TPC_RNTI), (0x85, False, PS_RNTI))
    for number, (tag, wake, rnti) in enumerate(plan):
        cmd = Command(tag=tag, slot=number + 1, coreset=1,
                      search_space_mask=1 << SET_SFI | 1 << SET_WAKE | 1 << SET_TPC,
                      llr_base=150 * number, wake_occasion=wake, window_tag=tag,
                      window_last=True)
        occasion = checked(cfg, cmd)
        target = occasion.candidates[0] if rnti != PS_RNTI or not wake else occasion.candidates[1]
        sc.say(f"occasion {tag:#04x}, wake-up occasion {int(wake)}: "
               f"{len(occasion.decodes())} decodes, RNTI {rnti:#06x} sent on raw candidate "
               f"{target.raw_idx}")
        sc.push(cmd, sc.image(cfg, cmd, [(target.raw_idx, sc.payload(SIZE), rnti)]))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    sc.read(CNT_DECISIONS)
    return sc
