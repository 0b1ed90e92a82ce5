# Reset with both cores decoding, and an APB access in the first cycle after it

from plw_vectors import (CMD_PUSH, CNT_OCCASIONS, CNT_TRIALS, ID, QUEUE_STATUS, RING_WR_PTR,
                         STATUS, Scenario, candidates)
from cores_abort import occasion
from cores_order import C_RNTI, SET_LONG, SET_SHORT, config

BLOCK_ID = 0x504C5701

# Cycles from the last outcome of the first command to the reset, while the worst trial of
# the second runs in one core and its short trials in the other
RESET_DELAYS = (250, 600)


def traffic(sc, cfg, first_tag):
    """A command of short trials, then one that starts with a worst trial, each with DCIs.
    Returns the outcomes of the first."""
    shorts = [(C_RNTI, dict(ss=SET_SHORT, al=1)), (C_RNTI, dict(ss=SET_SHORT, al=2))]
    first = occasion(sc, cfg, first_tag, 1, 1 << SET_SHORT, shorts, 0)
    occasion(sc, cfg, first_tag + 1, 5, 1 << SET_LONG | 1 << SET_SHORT,
             [(C_RNTI, dict(ss=SET_LONG))] + shorts, 400)
    occasion(sc, cfg, first_tag + 2, 9, 1 << SET_SHORT, shorts[:1], 0)
    return len(candidates.generate(cfg, first).decodes())


def build():
    sc = Scenario("cores_reset", seed=1505)
    cfg = config()
    cfg.search_spaces[SET_SHORT].num_candidates = [2, 3, 0, 0, 0]

    for number, delay in enumerate(RESET_DELAYS):
        sc.say(f"reset {delay} cycles after the first command's outcomes")
        sc.start_committed(cfg)
        trials = traffic(sc, cfg, 0x10 + 4 * number)
        sc.poll(CNT_TRIALS, trials)
        sc.wait(delay)
        sc.reset(cycles=3, prefix=True)
        if number == 0:
            sc.say("a push in the first cycle after the reset")
            sc.write(CMD_PUSH, 1, err=0)
        else:
            sc.say("a read in the first cycle after the reset")
            sc.read(ID, BLOCK_ID)
        sc.first_access()
        sc.ring(True)
        sc.poller(True)
        sc.sync()
        sc.poller(False)
        sc.read(STATUS)
        sc.read(QUEUE_STATUS)
        sc.read(CNT_TRIALS)
        sc.read(RING_WR_PTR)

    sc.say("a reset with an access whose setup phase falls in its last cycle")
    sc.start_committed(cfg)
    trials = traffic(sc, cfg, 0x30)
    sc.poll(CNT_TRIALS, trials)
    sc.wait(RESET_DELAYS[0])
    sc.reset_setup(2, 3, prefix=True)
    sc.write(CMD_PUSH, 1, err=0)
    sc.ring(True)
    sc.poller(True)
    sc.sync()

    sc.say("the block decodes as before after the resets")
    sc.start_committed(cfg)
    traffic(sc, cfg, 0x40)
    sc.sync()
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)
    return sc
