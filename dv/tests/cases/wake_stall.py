# Power controller holding ready low with the decision queue full

from plw_model import candidates
from plw_vectors import (CNT_DECISIONS, CNT_TRIALS, LLR_RELEASE, RING_WR_PTR, Scenario)
from wake_modes import C_RNTI, PS_RNTI, Windows, config

PLACEMENT = dict(ss=0, al=4, m=1)
MERGED = dict(ss=0, al=2, m=0)
NORMAL_DCI = dict(ss=1, al=8)

# Cycles allowed for the records of a stall, and then watched for no further output
RECORD_CYCLES = 60000
HOLD_CYCLES = 8000


def fill_queue(sc, w, first_window):
    """Four windows of one command each, decided by a hit, the default, a hit and the
    default. Every try finds room, and the four decisions fill the queue."""
    sc.say(f"windows {first_window} to {first_window + 3} fill the decision queue")
    sc.power(1)
    for window in range(first_window, first_window + 4):
        hit = (window - first_window) % 2 == 0
        sc.wait_room()
        w.occasion(window, True, [(PS_RNTI, PLACEMENT)] if hit else [])


def state(sc):
    """Counts the model has reached for everything pushed so far"""
    sc.drain()
    block = sc.model.block
    return dict(trials=block.counters[CNT_TRIALS], records=block.ring_records,
                decisions=block.counters[CNT_DECISIONS],
                release=(block.release_tag & 0xFF) | (block.release_count & 0xFF) << 8)


def normal_part(sc, cmd, cfg, before):
    """What the block must have done while cmd waits for room ahead of its first try or its
    closing default: everything before cmd, and the normal decodes of cmd with their DCI
    records. Its release waits, because its tries can still be fetched."""
    occasion = candidates.generate(cfg, cmd)
    normal = {cand.raw_idx for cand in occasion.decodes() if not cand.wake}
    sc.drain()
    records = [r for r in sc.model.block.records if r.tag == cmd.tag and r.kind == "DCI"]
    normal_records = [r for r in records if (r.words[0] >> 16) & 0x7F in normal]
    if not normal or not normal_records or len(normal_records) == len(records):
        raise ValueError(f"command {cmd.tag:#04x} needs a normal DCI and a 2_6 try")
    return dict(trials=before["trials"] + len(normal),
                records=before["records"] + len(normal_records),
                decisions=before["decisions"], release=before["release"])


def check_held(sc, expected):
    """Wait for the records the block must make, then check that it goes no further"""
    sc.poll(RING_WR_PTR, expected["records"], mask=0xFFFF, cycles=RECORD_CYCLES)
    sc.wait(HOLD_CYCLES)
    sc.read(RING_WR_PTR, expected["records"], mask=0xFFFF, progress=True)
    sc.read(CNT_TRIALS, expected["trials"], progress=True)
    sc.read(CNT_DECISIONS, expected["decisions"], progress=True)
    sc.read(LLR_RELEASE, expected["release"], mask=0xFFFF, progress=True)


def later_commands(w, next_window):
    """Two normal commands with a DCI each and a wake-up command that decides the next window"""
    for _ in range(2):
        w.occasion(0, False, [(C_RNTI, NORMAL_DCI)], mask=0b010, wake=False)
    w.occasion(next_window, True, [(PS_RNTI, PLACEMENT)])


def hold_closing_default(sc, w, cfg, window):
    """Window opened by a command with no 2_6 candidate and left undecided, then closed by a
    command with a normal DCI and a 2_6 DCI on disjoint CCEs, which waits with the default.
    Returns what the block must have done meanwhile."""
    sc.say(f"window {window} opened by a command with no 2_6 candidate and left undecided")
    sc.wait_room()
    w.occasion(window, False, [(C_RNTI, NORMAL_DCI)], mask=0b010)
    before = state(sc)
    sc.say(f"window {window + 1} closes window {window} and waits with the default")
    sc.wait_room()
    closing = w.occasion(window + 1, True, [(PS_RNTI, PLACEMENT), (C_RNTI, MERGED)],
                         mask=0b101)
    return normal_part(sc, closing, cfg, before)


def hold_first_try(sc, w, cfg, window):
    """Command of a new window that waits with its first try; returns what the block must
    have done meanwhile."""
    before = state(sc)
    sc.say(f"window {window} waits with its first try")
    sc.wait_room()
    trying = w.occasion(window, True, [(PS_RNTI, PLACEMENT), (C_RNTI, MERGED)], mask=0b101)
    return normal_part(sc, trying, cfg, before)


def release(sc):
    sc.say("the power controller takes the decisions again")
    sc.power(0, 50)
    sc.sync()
    sc.read(CNT_DECISIONS)
    sc.read(CNT_TRIALS)


def build():
    sc = Scenario("wake_stall", seed=131)
    cfg = config()
    sc.start_committed(cfg, ready_percent=50)
    w = Windows(sc, cfg)

    # Hold a default of WINDOW_LAST. The command of the new window has no 2_6 candidate, so it
    # makes no try and only its default needs room.
    fill_queue(sc, w, 1)
    sc.say("last command of window 5 waits with its default, later commands queued")
    last = w.occasion(5, True, [(C_RNTI, NORMAL_DCI)], mask=0b010)
    done = state(sc)
    if sc.model.block.records[-1].tag != last.tag or sc.model.block.records[-1].kind != "SUMMARY":
        raise ValueError("the model must end with the summary of the waiting command")
    held = dict(done, records=done["records"] - 1, decisions=done["decisions"] - 1)
    later_commands(w, 6)
    sc.say("its decodes, DCI record and release are made, its summary and later decodes wait")
    check_held(sc, held)
    release(sc)

    # Hold the default of a window closed by a new tag
    fill_queue(sc, w, 11)
    held = hold_closing_default(sc, w, cfg, 15)
    w.occasion(0, False, [(C_RNTI, NORMAL_DCI)], mask=0b010, wake=False)
    sc.say("its normal decode and DCI record are made, its tries and later decodes wait")
    check_held(sc, held)
    release(sc)

    # Hold the first try of a new window
    fill_queue(sc, w, 21)
    held = hold_first_try(sc, w, cfg, 25)
    w.occasion(0, False, [(C_RNTI, NORMAL_DCI)], mask=0b010, wake=False)
    sc.say("its normal decode and DCI record are made, its tries and later decodes wait")
    check_held(sc, held)
    release(sc)
    return sc
