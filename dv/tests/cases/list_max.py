# List sizes above LIST_MAX on a build with LIST_MAX below 8

import plw_vectors
from plw_vectors import (CFG_ERROR, CNT_HITS, CTRL_COMMIT, GLOBAL, INT_CFG_ERROR, INT_STATUS,
                         STATUS, CTRL, Command, Config, CoresetCfg, FieldCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)

C_RNTI = 0x51E3
SI_RNTI = 0xFFFF
NOISY = 0.75
CODE_LIST_SIZE = 1


def config(list_size):
    cfg = Config(numerology=1, list_size=list_size, cell_id=77, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=10, duration=2, interleaved=True,
                                 bundle_size=2, interleaver_size=2, shift_index=12)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b01,
                                          rnti_mask=0b11, num_candidates=[0, 0, 2, 1, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b11,
                                          rnti_mask=0b01, num_candidates=[2, 2, 1, 0, 0])
    for c, size in enumerate((24, 140)):
        cfg.size_classes[c].payload_size = size
        cfg.size_classes[c].rnti_mask = 0b11 if c == 0 else 0b01
        cfg.size_classes[c].fields = [FieldCfg(0, 5), FieldCfg(size - 8, 8), FieldCfg(0, 0),
                                      FieldCfg(0, 0)]
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


WANTED = [(SI_RNTI, dict(ss=0, al=4, cls=0)), (C_RNTI, dict(ss=1, al=2, cls=1)),
          (C_RNTI, dict(ss=1, al=1, cls=0))]


def occasion(sc, cfg, tag, slot, base, sigma=None):
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=0b11, llr_base=base)
    sc.say(f"occasion {tag:#04x}: {len(candidates.generate(cfg, cmd).decodes())} decodes"
           + ("" if sigma is None else ", low SNR"))
    sends = sc.pick(cfg, cmd, WANTED)
    image = sc.image(cfg, cmd, sends) if sigma is None else sc.image(cfg, cmd, sends, sigma)
    sc.push(cmd, image)


def refused(sc, list_size):
    """Commit the shadow with list_size and check the refusal by hand and by the model."""
    sc.say(f"commit list size {list_size}, above LIST_MAX {sc.list_max}")
    sc.write(INT_STATUS, INT_CFG_ERROR, err=0)
    sc.write(GLOBAL, config(list_size).to_registers()[GLOBAL], err=0)
    sc.write(CTRL, CTRL_COMMIT, err=0)
    sc.read(CFG_ERROR, CODE_LIST_SIZE)
    sc.read(INT_STATUS, INT_CFG_ERROR, mask=INT_CFG_ERROR)
    sc.read(STATUS, mask=0xFF01)
    sc.irq()


def build():
    list_max = plw_vectors.BUILD_LIST_MAX
    if list_max >= 8:
        raise ValueError("list_max needs vectors for a build with LIST_MAX below 8")
    sc = Scenario("list_max", seed=91)
    sc.watchdog(300000)
    sc.start(ring_size=6)

    # Refused before any commit
    sc.configure(config(2 * list_max), commit=False)
    refused(sc, 2 * list_max)

    sc.say(f"commit list size {list_max}")
    sc.write(GLOBAL, config(list_max).to_registers()[GLOBAL], err=0)
    sc.commit()
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)
    sc.read(STATUS, mask=0xFF01)
    active = config(list_max)
    occasion(sc, active, 0x40, 1, 0)
    occasion(sc, active, 0x41, 6, 200, sigma=NOISY)
    sc.sync()
    sc.read(CNT_HITS)

    # Refused while the largest list size is in force, which then stays
    refused(sc, 8)
    occasion(sc, active, 0x42, 10, 400, sigma=NOISY)
    sc.sync()
    sc.read(CNT_HITS)
    sc.read(STATUS, mask=0xFF01)
    return sc
