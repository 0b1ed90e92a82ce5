# Abort of a window tag reuser swept across the discarded 2_6 try ahead of it

from abort_window import progress, stall
from abort_window_discard import C_RNTI, LEARNED, PS_RNTI, SECOND, Rounds, config
from plw_model import candidates
from plw_vectors import (CNT_DECISIONS, CNT_TRIALS, RING_SIZE, Command, Scenario, cce_span,
                         find)

# Model points of the second abort: before WINDOW, after WINDOW, and after the summary
POINTS = [(0, False), (0, True), (None, None)]
SIDES = ["aborted", "window", "missed"]

# Command errors that fill a one-slot ring and the two places behind it, with tags that the
# rounds reach only after 250 pushes
RING_TAGS = (0x3D, 0x3E, 0x3F)


class Sweep:
    def __init__(self, key, name, position, delay, busy, offsets, reuse_last, normal=0,
                 ring=False, hit_m=None):
        self.key = key
        self.name = name
        self.position = position
        self.delay = delay
        self.busy = busy
        self.offsets = offsets
        self.reuse_last = reuse_last
        self.normal = normal
        self.ring = ring
        self.hit_m = hit_m


# The first abort lands delay cycles after the first LLR read of the try at position 1 or 2, as
# in abort_window_discard, and the second one offset cycles after the first. Offset 3 is the
# first that the abortwork step between them leaves. With the current RTL the last offset that
# finds no WINDOW is 89 with the try in its fetch, 29 in rate recovery and 10 in the decoder,
# and the summary of the second command is made 4 cycles after WINDOW. The sweeps of the first
# try run cycle by cycle to well past that point. Those of the second try, which wait for a
# whole decode of the first, step through it more coarsely away from the crossing.
FAR = [200, 400, 800, 1600]
SWEEPS = [
    Sweep("fetch", "first try in its fetch", 1, 10, False, list(range(3, 131)) + FAR, True),
    Sweep("recovery", "first try in rate recovery", 1, 70, False, list(range(3, 71)) + FAR,
          False),
    Sweep("decoder", "first try early in the decoder", 1, 500, True, list(range(3, 41)) + FAR,
          True),
    Sweep("late", "first try late in the decoder", 1, 900, True, list(range(3, 41)) + FAR,
          False),
    Sweep("second_fetch", "second try in its fetch", 2, 10, False,
          list(range(3, 80, 7)) + list(range(80, 96)) + list(range(100, 131, 10)) + FAR, False),
    Sweep("second_decoder", "second try in the decoder", 2, 500, True,
          list(range(3, 19)) + list(range(20, 41, 5)) + FAR, True),
]


def summaries(outcomes, tag):
    """Summary of tag in each model branch, which must leave every other output alone."""
    first = outcomes[0]
    others = [w for w, t in zip(first[0], first[1]) if t != tag]
    result = []
    for records, tags, decisions, releases in outcomes:
        if ([w for w, t in zip(records, tags) if t != tag] != others or decisions != first[2]
                or releases != first[3]):
            raise AssertionError(f"abort of {tag:#x}: the branches differ beyond its summary")
        own = [w for w, t in zip(records, tags) if t == tag]
        if len(own) != 1:
            raise AssertionError(f"abort of {tag:#x}: {len(own)} records, one summary expected")
        result.append(own[0])
    if len({tuple(words) for words in result}) != len(result):
        raise AssertionError(f"abort of {tag:#x}: two branches give the same summary")
    return result


def hit_slot(rounds, sweep, placement):
    """Advance the slot of the next push until the normal decode m = hit_m of set 1 shares
    no CCE with the 2_6 placement."""
    for _ in range(20):
        cmd = Command(tag=rounds.tag, slot=rounds.slot, coreset=0, search_space_mask=0b11,
                      wake_occasion=True)
        occasion = candidates.generate(rounds.cfg, cmd)
        hit = cce_span(occasion, find(occasion, ss=1, m=sweep.hit_m))
        if not hit & cce_span(occasion, find(occasion, **placement)):
            return
        rounds.slot = (rounds.slot + 1) % 20
    raise ValueError(f"no slot keeps decode m = {sweep.hit_m} of set 1 off the 2_6 placement")


def first_abort(sc, rounds, sweep, reuse_mask=0b01):
    """Push the last command of a window and a command that reuses its tag, abort the first
    while its 2_6 try is out, after normal outcomes of it when asked, and mark the abort.
    Returns both commands and CNT_TRIALS at the abort."""
    trials = sc.model.block.counters[CNT_TRIALS]
    if sweep.ring:
        stall(sc, RING_TAGS)

    # Send the 2_6 DCI on the try that the abort meets, behind a normal hit when asked, then
    # reuse the window tag behind it
    window = rounds.new_window()
    placement = LEARNED if sweep.position == 1 else SECOND
    sends = [(PS_RNTI, placement)]
    mask = 0b01
    if sweep.normal:
        where = dict(ss=1)
        if sweep.hit_m is not None:
            hit_slot(rounds, sweep, placement)
            where["m"] = sweep.hit_m
        sends.append((C_RNTI, where))
        mask = 0b11
    aborted = rounds.push("aborted", window, True, sends, mask)
    reused = rounds.push("reused", window, sweep.reuse_last, mask=reuse_mask)

    # Abort the first command while that try is out, counting from its first LLR read or
    # from the outcome of the first or second of its two normal decodes
    completed = sweep.normal + sweep.position - 1
    if completed:
        sc.poll(CNT_TRIALS, trials + completed)
    sc.poller(False)
    if not sweep.normal:
        sc.wait_llr(1)
    sc.wait(sweep.delay)
    if sweep.ring:
        progress(sc, RING_TAGS[-1], len(RING_TAGS))
    sc.abort(aborted.tag, completed=completed)
    sc.mark()
    sc.abort_work(sweep.busy)
    return aborted, reused, trials + completed


def run(sc, rounds, sweep, offset):
    sc.say(f"second abort {offset} cycles after the abort with the {sweep.name}")
    aborted, reused, trials = first_abort(sc, rounds, sweep)

    # Accept every summary of the second command that the model gives for an abort at an
    # unknown point, and name each by the side it shows
    outcomes = sc.branches(reused.tag, POINTS)
    expected = summaries(outcomes, reused.tag)
    sc.expect_any(reused.tag, expected[1:], [f"{sweep.key}-{side}" for side in SIDES])

    # Abort the second command, with the model on the branch before WINDOW. Behind a full
    # ring the reader must run to let the held outcome go, so the abort is placed by a wait
    # from the first one and can land a few cycles late when a ring read holds the bus.
    if sweep.ring:
        sc.ring(True)
        sc.poller(True)
        sc.wait(offset)
    else:
        sc.at(offset)
    sc.abort(reused.tag, completed=POINTS[0][0], window=POINTS[0][1])
    sc.poller(True)
    sc.sync()
    if sc.segments[-1].records[-1][0] != expected[0]:
        raise AssertionError(f"abort of {reused.tag:#x}: the model left the branch before WINDOW")
    if sc.model.block.counters[CNT_TRIALS] != trials:
        raise AssertionError("the model decoded a discarded try")
    sc.read(CNT_TRIALS)
    sc.read(CNT_DECISIONS)
    if sweep.ring:
        sc.write(RING_SIZE, 6, err=0)


def sweep_all(sc, rounds, sweeps):
    """Run every offset of each sweep, which must show both sides of the crossing"""
    for sweep in sweeps:
        for offset in sweep.offsets:
            run(sc, rounds, sweep, offset)
        sc.side_seen([f"{sweep.key}-aborted"])
        sc.side_seen([f"{sweep.key}-window", f"{sweep.key}-missed"])


def build_sweeps(name, seed, sweeps):
    """A case that learns the placement of the 2_6 DCI and runs the sweeps"""
    sc = Scenario(name, seed=seed)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)
    rounds = Rounds(sc, cfg)

    sc.say("learn the placement of the 2_6 DCI")
    rounds.learn()
    sweep_all(sc, rounds, sweeps)
    return sc


def build():
    return build_sweeps("abort_window_late", 211, SWEEPS)
