# Abort of a tag whose older command was flushed

from abort import config, occasion
from plw_vectors import QUEUE_STATUS, Command, Scenario


def build():
    sc = Scenario("abort_flushed", seed=91)
    cfg = config()
    sc.start_committed(cfg)

    sc.say("abort passes over an older flushed command with the same tag")
    occasion(sc, cfg, 0x30, 0, hits=False)
    occasion(sc, cfg, 0x31, 320, hits=False)
    sc.poll(QUEUE_STATUS, 0, mask=0xF)
    sc.push(Command(tag=0x77, slot=7, coreset=0, search_space_mask=0b1, llr_base=640))
    sc.read(QUEUE_STATUS, 1, mask=0xF, progress=True)
    sc.flush(in_queue=1)
    occasion(sc, cfg, 0x77, 640)

    # Abort while 0x31 decodes, once the younger 0x77 has left the queue
    sc.wait_records(1)
    sc.wait(1000)
    sc.read(QUEUE_STATUS, 0, mask=0xF, progress=True)
    sc.abort(0x77, completed=0)
    sc.sync()
    return sc
