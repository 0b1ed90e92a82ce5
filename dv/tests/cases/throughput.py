# Worst-case throughput: 32 decodes of 140 bits at aggregation level 16, list size 8

from plw_vectors import Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg

C_RNTI = 0x7E11
SLOT_CYCLES = 46080
DECODE_CYCLES = 1250
POSITIONS = 8


def config(cores=1):
    """Eight AL16 candidates of 140 bits, one on each AL16 position of a 135-CCE CORESET."""
    cfg = Config(numerology=3, list_size=8, cell_id=1007, c_rnti=C_RNTI, cores=cores)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=3, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1,
                                          rnti_mask=0b1, num_candidates=[0, 0, 0, 0, POSITIONS])
    cfg.size_classes[0].payload_size = 140
    cfg.size_classes[0].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def run(sc, cfg, commands, target, tag=0x70):
    """Push commands copies of the eight-hit occasion over one LLR image back to back and
    check the cycles from the first push to the last record accepted by AXI against target.
    Duplicates are not merged across commands, so every copy decodes its eight candidates."""
    decodes = POSITIONS * commands
    sc.say(f"{decodes} decodes, every one a hit, in {commands} commands over one LLR region")
    cmd = Command(tag=tag, slot=40, coreset=0, search_space_mask=0b1, llr_base=0)
    sends = sc.pick(cfg, cmd, [(C_RNTI, dict(al=16, m=m)) for m in range(POSITIONS)])
    image = sc.image(cfg, cmd, sends)
    sc.decode_cycles(0)
    for index in range(commands):
        cmd.tag = tag + index
        sc.push(cmd, image if index == 0 else None, share=commands)
        if index == 0:
            sc.throughput_start()
    sc.throughput_stop(decodes + commands, target)
    sc.sync()


def build():
    sc = Scenario("throughput", seed=66)
    sc.watchdog(200000)
    cfg = config()
    sc.start(ring_size=6)
    sc.configure(cfg)
    sc.wait_commit()
    run(sc, cfg, 4, SLOT_CYCLES)
    sc.decode_cycles(DECODE_CYCLES)
    return sc
