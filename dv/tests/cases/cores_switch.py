# Trials of a one-core epoch stay on core 0 while a commit of two cores takes effect, and back

from plw_vectors import (CNT_HITS, CNT_TRIALS, STATUS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg, candidates)

C_RNTI = 0x4D2B
SET_WORST = 0       # four AL16 candidates of 140 bits
SET_SHORT = 1       # AL1 and AL2 candidates of 12 bits


def config(cores):
    cfg = Config(numerology=1, list_size=8, cell_id=606, c_rnti=C_RNTI, cores=cores)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=2, bundle_size=6)
    cfg.search_spaces[SET_WORST] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                                  class_mask=1 << 0, rnti_mask=0b1,
                                                  num_candidates=[0, 0, 0, 0, 4])
    cfg.search_spaces[SET_SHORT] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                                  class_mask=1 << 1, rnti_mask=0b1,
                                                  num_candidates=[2, 2, 0, 0, 0])
    cfg.size_classes[0].payload_size, cfg.size_classes[0].rnti_mask = 140, 0b1
    cfg.size_classes[1].payload_size, cfg.size_classes[1].rnti_mask = 12, 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def push(sc, cfg, tag, slot):
    """A command whose four worst trials each carry a DCI, then four short trials with a DCI
    where its CCEs are free. Returns its decodes."""
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=1 << SET_WORST | 1 << SET_SHORT,
                  llr_base=(tag % 2) * 400)
    wanted = [(C_RNTI, dict(ss=SET_WORST, m=m)) for m in range(4)]
    wanted.append((C_RNTI, dict(ss=SET_SHORT, al=1)))
    sends = sc.pick(cfg, cmd, wanted, strict=False)
    occasion = candidates.generate(cfg, cmd)
    worst = sum(1 for raw, _, _ in sends if occasion.candidates[raw].level == 16)
    if worst < 4:
        raise ValueError(f"command {tag:#x}: only {worst} worst trials carry a DCI")
    decodes = len(occasion.decodes())
    sc.say(f"command {tag:#04x}: {decodes} decodes at {cfg.cores} core"
           f"{'s' if cfg.cores > 1 else ''}, DCIs on raw candidates {[s[0] for s in sends]}")
    sc.push(cmd, sc.image(cfg, cmd, sends))
    return decodes


def build():
    sc = Scenario("cores_switch", seed=3131, cores=False)
    sc.watchdog(400000)
    sc.start(ring_size=6)
    one, two = config(1), config(2)
    sc.configure(one)
    sc.wait_commit()
    sc.trials_base(0)

    sc.say("a commit of two cores takes effect while the trials of a one-core command decode")
    first = push(sc, one, 0x10, 3)
    sc.configure(two, previous=one)
    sc.wait_commit()
    sc.count(1, CNT_TRIALS, 0, first - 1, base=0)
    sc.read(STATUS, mask=0xFF03)
    sc.sync()
    sc.core_contexts(1, 0, 0)
    sc.core_contexts(0, first, first)

    sc.say("the two-core epoch decodes on both cores")
    second = push(sc, two, 0x11, 5)
    sc.sync()
    sc.core_contexts(1, 1, second - 1)
    sc.core_contexts(0, 1, second - 1)

    sc.say("a commit of one core takes effect while a two-core command decodes, and a one-core "
           "command follows it")
    sc.trials_base(2)
    third = push(sc, two, 0x12, 7)
    sc.configure(one, previous=two)
    sc.wait_commit()
    sc.count(7, CNT_TRIALS, 0, third - 1, base=6)
    fourth = push(sc, one, 0x13, 9)

    # Take the count once the two-core command has returned every outcome. The worst trials
    # of the one-core command then still wait for core 0, one after the other.
    sc.poll_trials(2, third)
    sc.core_contexts(1, 1, third)
    sc.core_contexts(0, 1, third + fourth)
    sc.sync()
    sc.core_contexts(1, 0, 0)
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
