# Commits that clear the wake-up history and commits that keep it

from plw_vectors import CNT_DECISIONS, RntiCfg, Scenario, SearchSpaceCfg
from wake_modes import PS_RNTI, Windows, config

LEARNED = dict(ss=0, al=4, m=1)
PROBE = dict(ss=0, al=2, m=1)


def changes():
    """(name, change, whether the commit changes the wake-up part of the configuration)."""
    def idle_wake_set(cfg, **fields):
        values = dict(enable=False, coreset=0, common=True, wake_up=True, class_mask=0b01,
                      rnti_mask=0b110, num_candidates=[0, 1, 0, 0, 0])
        values.update(fields)
        cfg.search_spaces[7] = SearchSpaceCfg(**values)

    yield "the same configuration again", lambda c: None, False
    yield "list size", lambda c: setattr(c, "list_size", 4), False
    yield "C-RNTI register", lambda c: setattr(c, "c_rnti", 0x2B5A), False
    yield "value of the SFI-RNTI entry", lambda c: setattr(c.rntis[2], "value", 0x00A6), False
    yield "dormancy bits and wake position of the 2_6 class", lambda c: (
        setattr(c.size_classes[0], "dormancy_bits", 2),
        setattr(c.size_classes[0], "wake_position", 7)), False
    yield "candidates of the normal UE set", lambda c: setattr(
        c.search_spaces[1], "num_candidates", [0, 1, 1, 1, 0]), False
    yield "a disabled CORESET", lambda c: setattr(c.coresets[2], "num_groups", 12), False
    yield "a disabled set that is not a wake-up set", lambda c: idle_wake_set(
        c, wake_up=False), False
    yield "WAKE_UP set on that disabled set", lambda c: idle_wake_set(c), True
    yield "candidates of the disabled wake-up set", lambda c: idle_wake_set(
        c, num_candidates=[0, 0, 1, 0, 0]), True
    yield "WAKE_UP cleared on the disabled set", lambda c: idle_wake_set(
        c, wake_up=False, num_candidates=[0, 0, 1, 0, 0]), True
    yield "PS_RNTI flag on a disabled RNTI entry", lambda c: c.rntis.__setitem__(
        5, RntiCfg(enable=False, ps_rnti=True, value=0x0555)), True
    yield "value of that disabled PS-RNTI entry", lambda c: c.rntis.__setitem__(
        5, RntiCfg(enable=False, ps_rnti=True, value=0x0556)), True
    yield "value of a disabled entry without the flag", lambda c: c.rntis.__setitem__(
        6, RntiCfg(enable=False, value=0x0666)), False
    yield "WAKE_CTRL.DEFAULT_WAKE", lambda c: setattr(c.wake, "default_wake", False), True
    yield "a second wake-up set enabled outside the mask", lambda c: idle_wake_set(
        c, enable=True, num_candidates=[0, 0, 1, 0, 0]), True
    yield "the second wake-up set disabled again", lambda c: idle_wake_set(
        c, enable=False, num_candidates=[0, 0, 1, 0, 0]), True


def build():
    sc = Scenario("wake_commit", seed=141)
    cfg = config(budget=1)
    sc.start_committed(cfg, ready_percent=60)
    w = Windows(sc, cfg)

    sc.say("two windows teach the history AL4 m = 1")
    w.occasion(1, True, [(PS_RNTI, LEARNED)])
    w.occasion(2, True, [(PS_RNTI, LEARNED)])
    sc.sync()

    window = 3
    for name, change, clears in changes():
        new = cfg.copy()
        change(new)
        sc.say(f"commit of {name}, which {'clears' if clears else 'keeps'} the history")
        sc.configure(new, previous=cfg)
        sc.wait_commit()
        cfg = new
        w.cfg = new

        # A budget of one tries only the learned placement while the history holds it, so
        # the 2_6 DCI at AL2 m = 1 is found only when the commit cleared the history
        w.occasion(window, True, [(PS_RNTI, PROBE)])
        sc.sync()
        decision = sc.segments[-1].decisions[-1]
        if decision[3] != window or bool(decision[4]) != clears:
            raise AssertionError(f"{name}: the model decided window {decision[3]} "
                                 f"{'from a hit' if decision[4] else 'by default'}")

        # Two more windows bring AL4 m = 1 back to the front of the history
        w.occasion(window + 1, True, [(PS_RNTI, LEARNED)])
        w.occasion(window + 2, True, [(PS_RNTI, LEARNED)])
        sc.sync()
        window += 3
    sc.read(CNT_DECISIONS)
    return sc
