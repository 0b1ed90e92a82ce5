# Second abort of a tag whose older command is aborted

from abort import config, occasion
from abort_shared import restore_ring, stall_ring
from plw_vectors import Scenario


def build():
    sc = Scenario("abort_twice", seed=90)
    cfg = config()
    sc.start_committed(cfg)

    # Fill a one-slot ring that nobody reads and the two places behind it
    sc.say("second abort while the aborted summary finds no room")
    stall_ring(sc, (0x10, 0x11, 0x12))
    occasion(sc, cfg, 0x66, 0, hits=False)
    occasion(sc, cfg, 0x66, 320)

    # Abort the older command once it reads, then abort the tag again
    sc.wait_llr(1)
    sc.wait(200)
    sc.abort_any(0x66, missed=False)
    sc.wait(3000)
    sc.abort(0x66, completed=0)
    restore_ring(sc, cfg, 0x67, 640)
    return sc
