# Flush with a commit marker in the queue

from abort import config, occasion
from plw_vectors import QUEUE_STATUS, RING_SIZE, STATUS, Command, Scenario


def build():
    sc = Scenario("flush", seed=89)
    cfg = config()
    sc.start_committed(cfg)
    occasion(sc, cfg, 0xC2, 320)
    sc.sync()

    sc.say("flush with a commit marker in the queue")
    new = config(payload=77)
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0xF0, slot=1, coreset=0, search_space_mask=0), level=2, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, 2, progress=True)
    occasion(sc, cfg, 0xD1, 0)
    sc.configure(new, previous=cfg)
    occasion(sc, new, 0xD2, 320)
    occasion(sc, new, 0xD3, 640)
    sc.read(QUEUE_STATUS, 6, progress=True)
    sc.flush(in_queue=5)
    sc.read(QUEUE_STATUS, 6, progress=True)
    sc.ring(True)
    sc.sync()
    sc.read(STATUS)
    occasion(sc, new, 0xD4, 0)
    sc.sync()
    return sc
