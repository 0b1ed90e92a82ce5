# Occasion queue overflow while a full decision queue stalls the block

from plw_vectors import (CMD0, CMD1, CNT_DECISIONS, CNT_HITS, CNT_TRIALS, INT_QUEUE_OVERFLOW,
                         INT_STATUS, LLR_RELEASE, QUEUE_STATUS, STATUS, Command, Scenario)
from wake_modes import C_RNTI, PS_RNTI, Windows, config
from wake_stall import (MERGED, NORMAL_DCI, PLACEMENT, check_held, fill_queue,
                        hold_closing_default, hold_first_try, release)

FILL_LIMIT = 16

# Buffer regions of 64 beats. The commands queued behind a stall lie clear of the regions that
# Windows gives by tag. The testbench holds the region of a refused push until the next
# accepted push is released, so that push must load another region.
QUEUED_BASE = 512
REFUSED_BASE = 960
FURTHER_BASE = 0


def queue_behind(sc, w, window, count):
    """The first count of seven commands of every kind behind the stalled one: normal DCIs, a
    budget-limited window decided by a hit in its second command, a window decided in its first
    command, and a window closed by the default."""
    bases = iter(range(QUEUED_BASE, REFUSED_BASE, 64))
    commands = [
        (0, False, [(C_RNTI, NORMAL_DCI)], 0b010, False),
        (window, False, [], 0b001, True),
        (window, True, [(PS_RNTI, PLACEMENT)], 0b001, True),
        (window + 1, False, [(PS_RNTI, PLACEMENT), (C_RNTI, MERGED)], 0b101, True),
        (window + 1, True, [(PS_RNTI, PLACEMENT)], 0b001, True),
        (window + 2, True, [], 0b001, True),
        (0, False, [(C_RNTI, dict(ss=1, al=4))], 0b010, False),
    ]
    if not 0 < count <= len(commands):
        raise ValueError(f"{count} commands behind the stall, at most {len(commands)}")
    for window_tag, last, sends, mask, wake in commands[:count]:
        w.occasion(window_tag, last, sends, mask=mask, wake=wake, base=next(bases))
    return window + 3


def overflow(sc, w, held, filler_tag, window):
    """Fill the occasion queue behind a stall, have one push refused, then release the stall"""
    check_held(sc, held)

    # Take up the stages behind the stalled command
    sc.say("command errors take every place the block has behind the stalled command")
    sc.fill(Command(tag=filler_tag, slot=1, coreset=0, search_space_mask=0), level=1,
            limit=FILL_LIMIT)
    sc.read(QUEUE_STATUS, 1, progress=True)

    # Fill the queue with occasions
    depth = sc.queue_depth
    sc.say(f"{depth - 1} occasions fill the occasion queue")
    refused_window = queue_behind(sc, w, window, depth - 1)
    sc.read(QUEUE_STATUS, depth, mask=0xF, progress=True)
    sc.write(INT_STATUS, 0x7F, err=0)
    sc.read(INT_STATUS, 0, mask=INT_QUEUE_OVERFLOW)
    sc.irq()

    # Refuse a push with a 2_6 DCI and a normal DCI in its region
    sc.say(f"a wake-up command of window {refused_window} is refused by the full queue")
    w.occasion(refused_window, True, [(PS_RNTI, PLACEMENT), (C_RNTI, MERGED)], mask=0b101,
               base=REFUSED_BASE, err=1)
    sc.read(INT_STATUS, INT_QUEUE_OVERFLOW, mask=INT_QUEUE_OVERFLOW)
    sc.irq()
    sc.read(CMD0)
    sc.read(CMD1)
    sc.read(QUEUE_STATUS, depth, mask=0xF, progress=True)
    sc.say("the block stays where the stall holds it")
    check_held(sc, held)

    # Release and check that nothing of the refused command appears
    release(sc)
    sc.read(CNT_HITS)
    sc.read(QUEUE_STATUS)
    sc.read(STATUS)
    sc.read(LLR_RELEASE, mask=0xFF)
    sc.read(INT_STATUS, INT_QUEUE_OVERFLOW, mask=INT_QUEUE_OVERFLOW)
    sc.write(INT_STATUS, INT_QUEUE_OVERFLOW, err=0)

    # Push again into the window of the refused command, which must still be open
    sc.say(f"the idle block takes a further command of window {refused_window}, which closes "
           "it with the default")
    w.occasion(refused_window, True, [(C_RNTI, MERGED)], mask=0b101, base=FURTHER_BASE)
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    sc.read(CNT_DECISIONS)
    sc.read(QUEUE_STATUS)
    sc.read(LLR_RELEASE, mask=0xFF)
    sc.read(INT_STATUS, 0, mask=INT_QUEUE_OVERFLOW)


def build():
    sc = Scenario("wake_stall_overflow", seed=173)
    cfg = config()
    sc.start_committed(cfg, ready_percent=50)
    w = Windows(sc, cfg)

    # Stall on the first try of a new window
    fill_queue(sc, w, 1)
    held = hold_first_try(sc, w, cfg, 5)
    overflow(sc, w, held, 0xF0, 6)

    # Start again from reset, because the model takes every filler push and the block only
    # those it has room for, so their counts of summaries and releases differ from here on
    sc.say("reset before the second stall")
    sc.reset()
    sc.start_committed(cfg, ready_percent=50)

    # Stall on the default of a window closed by a new tag
    fill_queue(sc, w, 21)
    held = hold_closing_default(sc, w, cfg, 25)
    overflow(sc, w, held, 0xF1, 27)
    return sc
