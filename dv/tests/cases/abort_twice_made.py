# Abort of a tag whose older command is aborted and its summary made

from abort import config, occasion
from abort_shared import error_command
from plw_vectors import LLR_RELEASE, RING_SIZE, Scenario


def build():
    sc = Scenario("abort_twice_made", seed=92)
    cfg = config()
    sc.start_committed(cfg)

    # Leave room behind a one-slot ring that nobody reads for one more summary
    sc.say("second abort once the aborted summary is made")
    sc.write(RING_SIZE, 0, err=0)
    sc.ring(False)
    for tag in (0x14, 0x15):
        error_command(sc, tag)
    occasion(sc, cfg, 0x68, 0, hits=False)
    sc.wait_llr(1)
    sc.wait(200)
    sc.abort_any(0x68)
    sc.poll(LLR_RELEASE, 3 << 8 | 0x68, mask=0xFFFF)
    sc.drain()

    # Push the younger command after the older release, so that its reads show its list
    occasion(sc, cfg, 0x68, 320, hits=False)
    sc.wait_llr(1)
    sc.abort_any(0x68, missed=False)
    sc.ring(True)
    sc.sync()

    sc.say("the ring back at 64 slots")
    sc.write(RING_SIZE, 6, err=0)
    occasion(sc, cfg, 0x69, 640)
    sc.sync()
    return sc
