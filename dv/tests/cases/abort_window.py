# Abort of a wake-up command whose window is already decided

from abort_shared import error_command
from plw_vectors import (CNT_TRIALS, LLR_RELEASE, RING_SIZE, Command, Scenario,
                         SearchSpaceCfg)
from wake_modes import C_RNTI, PS_RNTI, config

PLACEMENT = dict(ss=0, al=4, m=1)


def window_config():
    cfg = config(budget=0)
    # Add a normal common set of 26 decodes on two payload sizes, more than the block holds in
    # flight with four trial contexts and two cores
    cfg.search_spaces[3] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b11,
                                          rnti_mask=0b001, num_candidates=[6, 4, 2, 1, 0])
    return cfg


class Occasions:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.slot = 0

    def push(self, tag, mask, window=0, wake=True, sends=()):
        cmd = Command(tag=tag, slot=self.slot, coreset=0, search_space_mask=mask,
                      llr_base=64 * (tag % 8), wake_occasion=wake, window_tag=window)
        self.slot = (self.slot + 1) % 20
        self.sc.push(cmd, self.sc.image(self.cfg, cmd, self.sc.pick(self.cfg, cmd, list(sends))))

    def decide(self, tag, window):
        """Decide the window with a wake hit on the learned placement"""
        self.sc.say(f"window {window} decided by a wake hit in {tag:#04x}")
        self.push(tag, 0b001, window, sends=[(PS_RNTI, PLACEMENT)])
        self.sc.sync()


def stall(sc, tags):
    """Stop the reader of a one-slot ring and fill the record path with command errors, so
    that no outcome of a later decode can be taken"""
    sc.write(RING_SIZE, 0, err=0)
    sc.ring(False)
    for tag in tags:
        error_command(sc, tag)


def progress(sc, release_tag, releases):
    """Check the last LLR release and that no decode has returned since the last sync"""
    block = sc.model.block
    count = (block.release_count + releases) & 0xFF
    sc.read(LLR_RELEASE, release_tag | count << 8, mask=0xFFFF, progress=True)
    sc.read(CNT_TRIALS, block.counters[CNT_TRIALS], progress=True)


def restore(sc):
    sc.ring(True)
    sc.sync()
    sc.write(RING_SIZE, 6, err=0)


def build():
    sc = Scenario("abort_window", seed=97)
    cfg = window_config()
    sc.start_committed(cfg, ready_percent=100)
    occasions = Occasions(sc, cfg)

    # Abort a command with 2_6 candidates only while the command ahead of it is still being
    # issued, which is before its WINDOW dispositions are given
    occasions.decide(0x20, 1)
    sc.say("abort of a command with 2_6 candidates only, behind a stalled normal command")
    stall(sc, (0x10, 0x11, 0x12))
    occasions.push(0x21, 0b1000, wake=False, sends=[(C_RNTI, dict(ss=3, al=2))])
    occasions.push(0x22, 0b001, 1)
    sc.wait_llr(1)
    sc.wait(3000)
    progress(sc, 0x12, 3)
    sc.abort(0x22, completed=0, window=False)
    restore(sc)

    # Abort a command once both its normal decodes are issued and their outcomes held back.
    # No 2_6 try is out, so its WINDOW dispositions are given by then.
    occasions.decide(0x30, 2)
    sc.say("abort of a command whose normal decodes are issued and not returned")
    stall(sc, (0x13, 0x14, 0x15))
    occasions.push(0x31, 0b011, 2, sends=[(C_RNTI, dict(ss=1, al=4))])
    sc.wait_llr(1)
    sc.wait(3000)
    progress(sc, 0x31, 4)
    sc.abort(0x31, completed=0, window=True)
    restore(sc)

    sc.say("the next window after both aborts")
    occasions.decide(0x40, 3)
    return sc
