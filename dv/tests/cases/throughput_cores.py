# Worst-case throughput of two cores: 64 decodes of 140 bits at aggregation level 16, list size 8

import copy

from plw_vectors import Command, Scenario
from throughput import DECODE_CYCLES, POSITIONS, SLOT_CYCLES, config, run

# A worst trial from the front at least every 534 cycles, half the worst decode, keeps two
# cores fed
FRONT_CYCLES = 534
FRONT_COMMANDS = 8


def front(sc, cfg, tag=0x90):
    """Worst trials for the front on noise at list size 1, which the front does not depend
    on. Every decode stops early, so that two cores take the contexts faster than the front
    fills them."""
    sc.say(f"{POSITIONS * FRONT_COMMANDS} worst trials for the front, noise only, list size 1")
    previous = cfg
    cfg = copy.deepcopy(cfg)
    cfg.list_size = 1
    sc.configure(cfg, previous=previous)
    sc.wait_commit()
    cmd = Command(tag=tag, slot=41, coreset=0, search_space_mask=0b1, llr_base=0)
    image = sc.image(cfg, cmd)
    sc.front_cycles(0, 0)
    first = len(sc.model.block.trials)
    for index in range(FRONT_COMMANDS):
        # Start each command from an empty pool, in which the front does not wait
        cmd.tag = tag + index
        sc.front_gap()
        sc.push(cmd, image if index == 0 else None, share=FRONT_COMMANDS)
        sc.sync()
    outcomes = [trial.outcome for trial in sc.model.block.trials[first:]]
    stops = [outcome.stopped_at_bit for outcome in outcomes if outcome.result == "EARLY_STOP"]
    if len(stops) != len(outcomes):
        raise AssertionError(f"{len(outcomes) - len(stops)} noise decodes ran to the end")
    print(f"front: {len(stops)} noise decodes, stopped after {min(stops)} to {max(stops)} bits")

    # Count only the intervals in which the front did not wait for a context, which the cores
    # fill up after a few trials of each command
    sc.front_cycles(FRONT_CYCLES, 2 * FRONT_COMMANDS)


def build():
    sc = Scenario("throughput_cores", seed=67, cores=False)
    sc.watchdog(200000)
    cfg = config(cores=2)
    sc.start(ring_size=6)
    sc.configure(cfg)
    sc.wait_commit()
    run(sc, cfg, 8, SLOT_CYCLES)
    sc.decode_cycles(DECODE_CYCLES)
    front(sc, cfg)
    return sc
