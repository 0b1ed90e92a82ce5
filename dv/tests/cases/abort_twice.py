# Second abort of a tag whose older command is aborted

from abort import config, occasion
from abort_shared import error_command
from plw_vectors import RING_SIZE, Scenario


def build():
    sc = Scenario("abort_twice", seed=90)
    cfg = config()
    sc.start_committed(cfg)

    # Fill a one-slot ring that nobody reads and the two places behind it
    sc.say("second abort while the aborted summary finds no room")
    sc.write(RING_SIZE, 0, err=0)
    sc.ring(False)
    for tag in (0x10, 0x11, 0x12):
        error_command(sc, tag)
    occasion(sc, cfg, 0x66, 0, hits=False)
    occasion(sc, cfg, 0x66, 320)

    # Abort the older command once it reads, then abort the tag again
    sc.wait_llr(1)
    sc.wait(200)
    sc.abort_any(0x66, missed=False)
    sc.wait(3000)
    sc.abort(0x66, completed=0)
    sc.ring(True)
    sc.sync()

    sc.say("the ring back at 64 slots")
    sc.write(RING_SIZE, 6, err=0)
    occasion(sc, cfg, 0x67, 640)
    sc.sync()
    return sc
