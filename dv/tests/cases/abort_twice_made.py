# Abort of a tag whose older command is aborted and its summary made

from abort import config, occasion
from abort_shared import restore_ring, stall_ring
from plw_vectors import LLR_RELEASE, Scenario


def build():
    sc = Scenario("abort_twice_made", seed=92)
    cfg = config()
    sc.start_committed(cfg)

    # Leave room behind a one-slot ring that nobody reads for one more summary
    sc.say("second abort once the aborted summary is made")
    stall_ring(sc, (0x14, 0x15))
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
    restore_ring(sc, cfg, 0x69, 640)
    return sc
