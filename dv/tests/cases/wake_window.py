# Window state across commits, command errors, flushes and normal commands

from plw_vectors import (CNT_DECISIONS, QUEUE_STATUS, RING_SIZE, Command, Scenario)
from wake_modes import PS_RNTI, Windows, config

PLACEMENT = dict(ss=0, al=4, m=1)


def error_command(tag, window, last):
    """A wake-up command that fails with EMPTY_MASK."""
    return Command(tag=tag, slot=3, coreset=0, search_space_mask=0, wake_occasion=True,
                   window_tag=window, window_last=last)


def expect_decisions(sc, before, wanted):
    """Cross-check the model's decisions since before against (window, wake, from hit), where
    a wake of None stands for the payload bit of a hit."""
    decisions = [(d[3], bool(d[0]) if want[1] is not None else None, bool(d[4]))
                 for d, want in zip(sc.segments[-1].decisions[before:], wanted)]
    count = len(sc.segments[-1].decisions) - before
    if decisions != wanted or count != len(wanted):
        raise AssertionError(f"model decisions {sc.segments[-1].decisions[before:]}, the "
                             f"specification gives {wanted}")


def build():
    sc = Scenario("wake_window", seed=161)
    waking = config(budget=0, default_wake=True)
    sleeping = config(budget=0, default_wake=False)
    sc.start_committed(waking, ready_percent=60)
    w = Windows(sc, waking)

    sc.say("a window closed by a new tag takes the default of the command with the new tag")
    for old, new in ((waking, sleeping), (sleeping, waking)):
        w.cfg = old
        window = w.tag
        before = len(sc.segments[-1].decisions)
        w.occasion(window, False)
        sc.configure(new, previous=old)
        w.cfg = new
        w.occasion(window + 1, True)
        sc.sync()
        expect_decisions(sc, before, [(window, new.wake.default_wake, False),
                                      (window + 1, new.wake.default_wake, False)])

    sc.say("a command error with a new tag closes the window under its own configuration")
    before = len(sc.segments[-1].decisions)
    w.occasion(0x40, False)
    sc.configure(sleeping, previous=waking)
    sc.push(error_command(0x41, 0x41, False))
    sc.say("and a command error with WINDOW_LAST ends the window it opened")
    sc.push(error_command(0x42, 0x41, True))
    sc.sync()
    expect_decisions(sc, before, [(0x40, False, False), (0x41, False, False)])

    sc.say("normal commands and wake-up flags under a disabled wake-up mode leave the window")
    w.cfg = sleeping
    before = len(sc.segments[-1].decisions)
    w.occasion(0x50, False)
    w.occasion(0x51, True, mask=0b010, wake=False)
    disabled = config(budget=0, default_wake=False)
    disabled.wake.enable = False
    sc.configure(disabled, previous=sleeping)
    w.cfg = disabled
    w.occasion(0x52, True, [(PS_RNTI, PLACEMENT)])
    sc.wait_commit()
    sc.configure(sleeping, previous=disabled)
    w.cfg = sleeping
    w.occasion(0x50, True, [(PS_RNTI, PLACEMENT)])
    sc.sync()
    expect_decisions(sc, before, [(0x50, None, True)])

    sc.say("flushed wake-up commands leave the window open")
    before = len(sc.segments[-1].decisions)
    w.occasion(0x60, False)
    sc.sync()
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0xF0, slot=1, coreset=0, search_space_mask=0), level=2, limit=64)
    sc.wait(3000)
    w.occasion(0x61, True)
    w.occasion(0x60, True)
    sc.push(error_command(0x62, 0x62, True))
    sc.read(QUEUE_STATUS, 5, progress=True)
    sc.flush(in_queue=5)
    sc.ring(True)
    w.occasion(0x60, True, [(PS_RNTI, PLACEMENT)])
    sc.sync()
    expect_decisions(sc, before, [(0x60, None, True)])
    sc.write(RING_SIZE, 6, err=0)
    sc.read(CNT_DECISIONS)
    return sc
