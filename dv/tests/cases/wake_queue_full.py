# Defaults and tries that wait for room in a full decision queue

from plw_vectors import CNT_DECISIONS, CNT_TRIALS, INT_STATUS, INT_WAKE, Command, Scenario
from wake_modes import C_RNTI, PS_RNTI, Windows, config

PLACEMENT = dict(ss=0, al=4, m=1)


def build():
    sc = Scenario("wake_queue_full", seed=221)
    cfg = config(budget=0, default_wake=True)
    sc.start_committed(cfg, ready_percent=60)
    w = Windows(sc, cfg)

    def error(window, last):
        sc.push(Command(tag=w.tag, slot=2, coreset=0, search_space_mask=0, wake_occasion=True,
                        window_tag=window, window_last=last))
        w.tag = (w.tag + 1) & 0xFF

    for round_number in range(2):
        base = 16 * round_number
        sc.say("the power controller holds ready low while four decisions fill the queue")
        sc.power(1)
        w.occasion(base + 1, True, [(PS_RNTI, PLACEMENT)])
        w.occasion(base + 2, True)
        error(base + 3, False)
        error(base + 4, True)
        sc.settle()
        sc.say("the default of a window closed by a command error waits for room")
        error(base + 5, True)

        # Push the four commands behind the stall only once it has taken the waiting command,
        # so that they fit a queue of four
        sc.settle()
        sc.say("a normal command and the normal decodes of a wake-up command go on")
        w.occasion(base + 5, True, [(C_RNTI, dict(ss=1, al=4))], mask=0b010, wake=False)
        w.occasion(base + 6, False, [(C_RNTI, dict(ss=1, al=4)), (PS_RNTI, dict(ss=0, al=2))],
                   mask=0b011)
        sc.say("a window closed by a new tag while the queue is full")
        w.occasion(base + 7, False)
        w.occasion(base + 8, True, [(PS_RNTI, PLACEMENT)])
        sc.wait(20000 if round_number == 0 else 300)
        sc.power(0, 30 if round_number == 0 else 5)
        sc.sync()
        sc.read(CNT_DECISIONS)
        sc.read(CNT_TRIALS)
        sc.read(INT_STATUS, INT_WAKE, mask=INT_WAKE)
        sc.write(INT_STATUS, INT_WAKE, err=0)
    return sc
