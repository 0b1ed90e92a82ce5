# Epoch, release count and wake-up history across the wrap of the epoch

from plw_vectors import (CNT_DECISIONS, CNT_HITS, CNT_OCCASIONS, CNT_TRIALS, INT_STATUS,
                         LLR_RELEASE, STATUS, Command, Scenario)
from wake_modes import PS_RNTI, Windows, config

LEARNED = dict(ss=0, al=4, m=1)
MOVED = dict(ss=0, al=2, m=1)


class Epochs:
    """Commits that take effect one at a time, each followed by a command error."""

    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.epoch = 1
        self.tag = 0

    def commit(self, cfg=None, wait=True):
        new = cfg or self.cfg
        self.sc.configure(new, previous=self.cfg)
        self.cfg = new
        self.epoch = (self.epoch + 1) & 0xFF
        if wait:
            self.sc.wait_commit()

    def advance(self, until):
        """Plain commits up to epoch until, with one release and summary for each."""
        while self.epoch != until:
            self.commit()
            self.sc.push(Command(tag=self.tag, slot=self.epoch % 20, coreset=0,
                                 search_space_mask=0))
            self.tag = (self.tag + 1) & 0x3F
        self.sc.sync()
        self.sc.read(STATUS)


def build():
    sc = Scenario("epoch_wrap", seed=171)
    waking = config(budget=1, default_wake=True)
    sleeping = config(budget=1, default_wake=False)
    sc.start_committed(waking, ready_percent=70)
    w = Windows(sc, waking)
    epochs = Epochs(sc, waking)

    sc.say("the history learns AL4 m = 1 in epoch 1")
    w.occasion(1, True, [(PS_RNTI, LEARNED)])
    w.occasion(2, True, [(PS_RNTI, LEARNED)])
    sc.sync()

    sc.say("plain commits up to epoch 254, the release count wraps on the way")
    epochs.advance(254)
    sc.read(LLR_RELEASE)
    sc.read(CNT_OCCASIONS)

    sc.say("a wake-up commit takes effect as epoch 255 and clears the history")
    epochs.commit(sleeping)
    w.cfg = sleeping
    w.occasion(3, True, [(PS_RNTI, MOVED)])
    sc.sync()

    sc.say("a plain commit wraps the epoch to 0 and keeps the history")
    epochs.commit()
    sc.read(STATUS, mask=0xFF03)
    w.occasion(4, True, [(PS_RNTI, LEARNED)])
    sc.say("hits in epoch 0 enter the history cleared in epoch 255")
    w.occasion(5, True, [(PS_RNTI, LEARNED)])
    w.occasion(6, True, [(PS_RNTI, LEARNED)])
    w.occasion(7, True, [(PS_RNTI, LEARNED)])
    sc.sync()

    sc.say("plain commits up to epoch 255 again")
    epochs.advance(255)
    w.occasion(8, True, [(PS_RNTI, LEARNED)])
    sc.sync()

    sc.say("a wake-up commit wraps the epoch while a 2_6 try of epoch 255 is in flight")
    w.occasion(9, True, [(PS_RNTI, LEARNED)])
    sc.wait_llr(1)
    epochs.commit(waking, wait=False)
    w.cfg = waking
    sc.say("the hit of epoch 255 must not enter the history cleared in epoch 0")
    w.occasion(10, True, [(PS_RNTI, MOVED)])
    w.occasion(11, True, [(PS_RNTI, MOVED)])
    sc.sync()
    sc.read(STATUS)
    sc.read(LLR_RELEASE)
    sc.read(INT_STATUS, mask=0x41)
    for counter in (CNT_OCCASIONS, CNT_TRIALS, CNT_HITS, CNT_DECISIONS):
        sc.read(counter)
    return sc
