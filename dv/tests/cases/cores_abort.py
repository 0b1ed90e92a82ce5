# Abort of a command whose trials are spread over the contexts, both cores and the merge

from plw_vectors import (CNT_HITS, CNT_TRIALS, LLR_RELEASE, Command, CoresetCfg, Scenario,
                         SearchSpaceCfg, candidates)
from cores_order import C_RNTI, SET_LONG, SET_SHORT, config
from cross_carrier import pick

# Cycles from the last outcome of the command ahead to the abort. The aborted command starts
# with a worst trial, which takes about a thousand cycles in a core, so none of its outcomes
# can reach the disposition table before the abort, at either core count, and a read of
# CNT_TRIALS right after the abort checks this. With two cores its short trials meanwhile
# run in the other core, wait in the merge and wait in a context.
ABORT_DELAYS = (40, 150, 300, 450, 600)

# Cycles from the first LLR read of the command ahead to the abort, while its worst trial
# decodes in one core and the short trials of the aborted command pass through the other core,
# the merge and the contexts. CNT_TRIALS read right after the abort must not have moved.
BESIDE_DELAYS = (350, 550, 750, 950, 1100)

# Cycles from the first LLR read of the command ahead to the abort, while its worst trial
# decodes in core 0 and the worst trial of the aborted command in core 1. The decode in core 1
# must end within the abort bound of 16 cycles, far short of the thousand it would run on.
WORST_DELAYS = (600, 900)
ABORT_END = 16

# Sets of the same trials on a small CORESET, whose occasions sit apart in the LLR buffer
SET_LONG_SMALL = 2
SET_SHORT_SMALL = 3


def occasion(sc, cfg, tag, slot, mask, wanted, base, coreset=0):
    """Push a command in the first slot from slot on whose candidates take every send apart."""
    for tried in range(slot, slot + 20):
        cmd = Command(tag=tag, slot=tried % 20, coreset=coreset, search_space_mask=mask,
                      llr_base=base)
        try:
            sends = pick(sc, cfg, cmd, wanted)
        except ValueError:
            continue
        sc.push(cmd, sc.image(cfg, cmd, sends))
        return cmd
    raise ValueError(f"no slot places the sends of {tag:#x} apart")


def build():
    sc = Scenario("cores_abort", seed=1303)
    cfg = config()
    # Three short trials per command ahead of and behind the aborted one
    cfg.search_spaces[SET_SHORT].num_candidates = [1, 2, 0, 0, 0]
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=16, duration=2, bundle_size=6)
    for small, large in ((SET_LONG_SMALL, SET_LONG), (SET_SHORT_SMALL, SET_SHORT)):
        cfg.search_spaces[small] = SearchSpaceCfg(**vars(cfg.search_spaces[large]))
        cfg.search_spaces[small].coreset = 1
    sc.start_committed(cfg)
    trials = 0

    for round_number, delay in enumerate(ABORT_DELAYS):
        ahead, aborted, behind = (0x40 + 4 * round_number + k for k in range(3))
        sc.say(f"abort of {aborted:#04x} {delay} cycles after the last outcome of {ahead:#04x}")
        shorts = [(C_RNTI, dict(ss=SET_SHORT, al=1)), (C_RNTI, dict(ss=SET_SHORT, al=2))]
        first = occasion(sc, cfg, ahead, 2 + round_number, 1 << SET_SHORT, shorts, 0)
        occasion(sc, cfg, aborted, 7 + round_number, 1 << SET_LONG | 1 << SET_SHORT,
                 [(C_RNTI, dict(ss=SET_LONG))] + shorts, 400)
        occasion(sc, cfg, behind, 11 + round_number, 1 << SET_SHORT, shorts[:1], 0)

        # Place the abort by the outcome count, which the worst trial then holds still
        trials += len(candidates.generate(cfg, first).decodes())
        sc.poll(CNT_TRIALS, trials)
        sc.wait(delay)
        sc.abort(aborted, completed=0)
        sc.read(CNT_TRIALS, trials, progress=True)
        sc.sync()
        sc.drain()
        trials = sc.model.block.counters[CNT_TRIALS]
        sc.read(CNT_TRIALS, trials)
        sc.read(LLR_RELEASE)

    for key, delay in enumerate(BESIDE_DELAYS):
        ahead, aborted, behind = (0xA0 + 4 * key + k for k in range(3))
        sc.say(f"abort of {aborted:#04x} beside the worst trial of {ahead:#04x}, {delay} cycles "
               f"after its first read")
        shorts = [(C_RNTI, dict(ss=SET_SHORT_SMALL, al=1)),
                  (C_RNTI, dict(ss=SET_SHORT_SMALL, al=2))]
        sc.trials_base(key)
        occasion(sc, cfg, ahead, 2 + key, 1 << SET_LONG_SMALL,
                 [(C_RNTI, dict(ss=SET_LONG_SMALL))], 0, coreset=1)
        occasion(sc, cfg, aborted, 7 + key, 1 << SET_SHORT_SMALL, shorts, 300, coreset=1)
        occasion(sc, cfg, behind, 11 + key, 1 << SET_SHORT_SMALL, shorts, 600, coreset=1)
        sc.wait_llr(1)
        sc.wait(delay)
        sc.abort(aborted, completed=0)
        sc.count(3 * key + 1, CNT_TRIALS, 0, 0, base=3 * key)
        sc.sync()

    for number, delay in enumerate(WORST_DELAYS):
        key = len(BESIDE_DELAYS) + number
        ahead, aborted, behind = (0xC0 + 4 * number + k for k in range(3))
        sc.say(f"abort of {aborted:#04x} while its worst trial decodes beside that of {ahead:#04x}, "
               f"{delay} cycles after the first read")
        worst = [(C_RNTI, dict(ss=SET_LONG_SMALL))]
        shorts = [(C_RNTI, dict(ss=SET_SHORT_SMALL, al=1))]
        sc.trials_base(key)
        occasion(sc, cfg, ahead, 2 + number, 1 << SET_LONG_SMALL, worst, 0, coreset=1)
        occasion(sc, cfg, aborted, 7 + number, 1 << SET_LONG_SMALL, worst, 300, coreset=1)
        occasion(sc, cfg, behind, 11 + number, 1 << SET_SHORT_SMALL, shorts, 600, coreset=1)
        sc.wait_llr(1)
        sc.wait(delay)
        sc.abort(aborted, completed=0)
        sc.count(3 * key + 1, CNT_TRIALS, 0, 0, base=3 * key)
        sc.sync()
        if sc.cores != 1:
            sc.abort_end(1, ABORT_END)
    sc.read(CNT_HITS)
    return sc
