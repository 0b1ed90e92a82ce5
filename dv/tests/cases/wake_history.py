# Wake-up history cleared by a commit that changes only the PS-RNTI value

from plw_vectors import CNT_DECISIONS, Scenario
from wake_modes import PS_RNTI, Windows, config

NEW_PS_RNTI = 0x3C3C


def build():
    sc = Scenario("wake_history", seed=91)
    cfg = config(budget=1)
    sc.start_committed(cfg, ready_percent=50)
    w = Windows(sc, cfg)
    learned = dict(ss=0, al=4, m=1)
    moved = dict(ss=0, al=2, m=1)

    sc.say("two windows teach the history one placement")
    w.occasion(1, True, [(PS_RNTI, learned)])
    w.occasion(2, True, [(PS_RNTI, learned)])
    sc.sync()

    sc.say("a commit that changes only the PS-RNTI value clears the history")
    changed = config(budget=1)
    changed.rntis[1].value = NEW_PS_RNTI
    sc.configure(changed, previous=cfg)
    w.cfg = changed

    sc.say("the next window searches in full and finds the moved placement")
    w.occasion(3, True, [(NEW_PS_RNTI, moved)])
    w.occasion(4, True, [(NEW_PS_RNTI, moved)])
    sc.sync()
    sc.read(CNT_DECISIONS)
    return sc
