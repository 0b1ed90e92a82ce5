# Flush with a commit marker in the queue

from abort import config, occasion
from plw_vectors import QUEUE_STATUS, RING_SIZE, STATUS, Command, Scenario


def build():
    sc = Scenario("flush", seed=89)
    cfg = config()
    sc.start_committed(cfg)
    occasion(sc, cfg, 0xC2, 320)
    sc.sync()

    # Fill less and push one command fewer in a queue of fewer than six entries, which the flush
    # then finds full
    sc.say("flush with a commit marker in the queue")
    new = config(payload=77)
    if sc.queue_depth < 4:
        raise ValueError(f"a queue of {sc.queue_depth} entries cannot hold the flushed commands")
    level = min(2, sc.queue_depth - 3)
    later = [(0xD2, 320), (0xD3, 640)][:sc.queue_depth - level - 2]
    entries = level + 2 + len(later)
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0xF0, slot=1, coreset=0, search_space_mask=0), level=level, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, level, progress=True)
    occasion(sc, cfg, 0xD1, 0)
    sc.configure(new, previous=cfg)
    for tag, base in later:
        occasion(sc, new, tag, base)
    sc.read(QUEUE_STATUS, entries, progress=True)
    sc.flush(in_queue=entries - 1)
    sc.read(QUEUE_STATUS, entries, progress=True)
    sc.ring(True)
    sc.sync()
    sc.read(STATUS)
    occasion(sc, new, 0xD4, 0)
    sc.sync()
    return sc
