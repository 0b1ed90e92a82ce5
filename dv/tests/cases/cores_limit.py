# GLOBAL.CORES against DEC_CORES of the build: refused above it, taken up to it

from plw_vectors import (CFG_ERROR, CNT_HITS, GLOBAL, INT_CFG_ERROR, INT_STATUS, STATUS, Command,
                         Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg)
from plw_model.block import check_config
from cross_carrier import describe, pick

C_RNTI = 0x2D1C
SI_RNTI = 0xFFFF
CORES_CODE = 22
LIST_SIZE_CODE = 1


def config(cores, payload=40, list_size=4):
    cfg = Config(numerology=1, list_size=list_size, cell_id=91, c_rnti=C_RNTI, cores=cores)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=20, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=1 << 0,
                                          rnti_mask=0b10, num_candidates=[0, 0, 2, 1, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=1 << 1, rnti_mask=0b01,
                                          num_candidates=[0, 2, 2, 1, 1])
    cfg.size_classes[0].payload_size, cfg.size_classes[0].rnti_mask = 31, 0b10
    cfg.size_classes[1].payload_size, cfg.size_classes[1].rnti_mask = payload, 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def refused_by_specification(cfg, dec_cores):
    """(code, index) that the specification gives for the core count alone: code 1 first for a
    bad list size, then code 22 for a count of 0 or above DEC_CORES."""
    if cfg.list_size not in (1, 2, 4, 8):
        return LIST_SIZE_CODE, 0
    if cfg.cores == 0 or cfg.cores > dec_cores:
        return CORES_CODE, 0
    return 0, 0


def decode(sc, cfg, tag, slot):
    """A command with a DCI in each set, under the configuration in force."""
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=0b11,
                  llr_base=(tag % 2) * 400)
    describe(sc, cfg, cmd)
    wanted = [(SI_RNTI, dict(ss=0, al=8)), (C_RNTI, dict(ss=1, al=4)), (C_RNTI, dict(ss=1, al=2))]
    sc.push(cmd, sc.image(cfg, cmd, pick(sc, cfg, cmd, wanted)))
    sc.sync()


def build():
    sc = Scenario("cores_limit", seed=2222, cores=False)
    dec_cores = sc.dec_cores
    sc.say(f"core counts on a build with DEC_CORES {dec_cores}")
    sc.watchdog(400000)
    sc.start(ring_size=6)
    in_force = config(1)
    sc.configure(in_force)
    sc.wait_commit()
    sc.read(CFG_ERROR, 0)
    decode(sc, in_force, 0x10, 1)

    # Each commit changes the payload size of the UE-specific class too, so that the decode
    # behind it shows which configuration is in force
    attempts = ((2, 44, 4), (3, 48, 4), (0, 52, 4), (2, 56, 3), (1, 60, 4), (2, 64, 4),
                (3, 68, 4), (1, 72, 4))
    for number, (cores, payload, list_size) in enumerate(attempts):
        shadow = config(cores, payload, list_size)
        rule = refused_by_specification(shadow, dec_cores)
        model = check_config(shadow, sc.list_max, dec_cores)
        if model != rule:
            raise AssertionError(f"cores {cores}, list size {list_size}: model {model}, "
                                 f"specification {rule}")
        verdict = "refused with code %d" % rule[0] if rule[0] else "taken"
        sc.say(f"commit of GLOBAL.CORES {cores}, list size {list_size}, payload {payload}: "
               f"{verdict}")
        sc.configure(shadow, commit=False, previous=in_force)
        sc.read(GLOBAL)
        sc.commit(err=0)
        sc.read(CFG_ERROR)
        sc.read(INT_STATUS, mask=INT_CFG_ERROR)
        sc.irq()
        if rule[0]:
            sc.write(INT_STATUS, INT_CFG_ERROR, err=0)
            sc.read(STATUS, mask=0xFF03)
        else:
            sc.wait_commit()
            sc.read(STATUS, mask=0xFF03)
            in_force = shadow
        decode(sc, in_force, 0x20 + number, 2 + number)
        sc.configure(in_force, commit=False, previous=shadow)
    sc.read(CNT_HITS)
    return sc
