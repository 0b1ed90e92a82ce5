# Abort of a window tag reuser with normal decodes, placed by the count of decodes

from abort_window_discard import Rounds, config
from abort_window_late import Sweep, first_abort, summaries
from plw_model import candidates
from plw_vectors import CNT_TRIALS, Scenario

# Cycles from the count read before the second abort to the abort, and from the abort to the
# count read after it
BEFORE = 2
AFTER = 4

# The first abort lands in the fetch or early in the decode of the first 2_6 try, and the
# second follows offset cycles later. With the current RTL the last offset that finds no
# WINDOW is 86 with the try in its fetch and 15 in the decoder, the first normal outcome of
# the second command returns about 700 cycles after the first abort and the second one
# 1,100 to 1,350 cycles after it, as the noise of each round gives. The sweeps run cycle by
# cycle across the first crossing and step through the decodes.
SWEEPS = [
    Sweep("fetch", "first try in its fetch", 1, 10, False,
          list(range(5, 20)) + list(range(20, 80, 4)) + list(range(80, 100))
          + list(range(100, 1800, 25)), True),
    Sweep("decoder", "first try early in the decoder", 1, 500, True,
          list(range(5, 30)) + list(range(30, 1800, 25)), False),
]


def points(normal):
    """Model points of the second abort: each count of returned normal outcomes before and
    after WINDOW, all of them, which come after it, and a missed abort"""
    result = []
    for completed in range(normal):
        result += [(completed, False), (completed, True)]
    return result + [(normal, True), (None, None)]


def run(sc, rounds, cfg, sweep, offset, key):
    sc.say(f"second abort {offset} cycles after the abort with the {sweep.name}")

    # Start from reset, so that CNT_TRIALS is known whichever summary the last round showed
    sc.reset()
    sc.start_committed(cfg, ready_percent=100)
    rounds.learn()
    aborted, reused, trials = first_abort(sc, rounds, sweep, reuse_mask=0b11)
    normal = sum(1 for cand in candidates.generate(cfg, reused).decodes() if not cand.wake)

    # Allow a summary with a count of normal outcomes only where CNT_TRIALS, read just
    # before and just after the abort, allows that count, which with two cores can rise by
    # two between the reads. WINDOW comes before the last normal outcome, and the summary
    # after it, so a missed abort needs all of them returned. The other way to miss, an abort
    # before the candidate list is built, is allowed while no normal outcome has returned.
    allowed = points(normal)
    words = summaries(sc.branches(reused.tag, allowed), reused.tag)
    before, after = 2 * key, 2 * key + 1
    entries = []
    for (completed, window), summary in zip(allowed, words):
        if completed is None:
            side = "missed"
            conditions = [(before, before, trials), (after, after, trials + normal)]
        else:
            side = "window" if window else "aborted"
            conditions = [(before, after, trials + completed)]
        for condition in conditions:
            entries.append((summary, *condition, f"{sweep.key}-{side}"))
    sc.expect_observed(reused.tag, entries[0][1:4], [entry[:4] for entry in entries[1:]],
                       [entry[4] for entry in entries])

    # Abort the second command between two reads of the count, with the model on the branch
    # before any outcome and before WINDOW
    counts = [trials + completed for completed in range(normal + 1)]
    sc.at(offset - BEFORE)
    sc.observe(before, CNT_TRIALS, counts)
    sc.at(offset)
    sc.abort(reused.tag, completed=0, window=False)
    sc.at(offset + AFTER)
    sc.observe(after, CNT_TRIALS, counts)
    sc.poller(True)
    sc.sync()
    if sc.segments[-1].records[-1][0] != words[0]:
        raise AssertionError(f"abort of {reused.tag:#x}: the model left the branch before WINDOW")


def build():
    sc = Scenario("abort_window_reuse", seed=227)
    cfg = config()
    rounds = Rounds(sc, cfg)
    key = 0
    for sweep in SWEEPS:
        for offset in sweep.offsets:
            run(sc, rounds, cfg, sweep, offset, key)
            key += 1
        sc.side_seen([f"{sweep.key}-aborted"])
        sc.side_seen([f"{sweep.key}-window", f"{sweep.key}-missed"])
    return sc
