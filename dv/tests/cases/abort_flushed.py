# Abort of a tag whose older command was flushed

from abort import config, occasion
from abort_shared import restore_ring, stall_ring
from plw_vectors import LLR_RELEASE, QUEUE_STATUS, Command, Scenario


def build():
    sc = Scenario("abort_flushed", seed=91)
    cfg = config()
    sc.start_committed(cfg)

    # Stall the records behind a one-slot ring that nobody reads
    sc.say("abort passes over an older flushed command with the same tag")
    stall_ring(sc)
    occasion(sc, cfg, 0x30, 0, hits=False)
    occasion(sc, cfg, 0x31, 320, hits=False)

    # Flush an older command of the tag in the queue
    sc.poll(QUEUE_STATUS, 0, mask=0xF)
    sc.push(Command(tag=0x77, slot=7, coreset=0, search_space_mask=0b1, llr_base=640))
    sc.read(QUEUE_STATUS, 1, mask=0xF, progress=True)
    sc.flush(in_queue=1)

    # Push the younger command once every older one is released, so that its reads show its list
    sc.poll(LLR_RELEASE, 3 << 8 | 0x77, mask=0xFFFF)
    sc.drain()
    occasion(sc, cfg, 0x77, 640, hits=False)
    sc.wait_llr(1)
    sc.abort_any(0x77, missed=False)
    restore_ring(sc, cfg, 0x78, 0)
    return sc
