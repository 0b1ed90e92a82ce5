# Flush at every queue state, abort of a command with only decodes in flight, window closed by a new tag

from abort import occasion, single_decode_config
from cover_dispositions import PS_RNTI, ROUNDS, Occasions, config as wake_config
from plw_vectors import CLK_CTRL, QUEUE_STATUS, RING_SIZE, Command, Scenario


def build():
    sc = Scenario("cover_queue", seed=131)
    cfg = single_decode_config()
    sc.start_committed(cfg)
    sc.say("decoder clock held for eight cycles after it was last needed")
    sc.write(CLK_CTRL, 8 << 8, err=0)

    sc.say("flush with an empty queue")
    sc.flush(in_queue=0)
    occasion(sc, cfg, 0xC1, 0)
    sc.sync()

    # Leave the queue short of full, so that the flush finds commands only
    sc.say("flush of commands only, behind a stalled block")
    depth = sc.queue_depth
    if depth < 4:
        raise ValueError(f"a queue of {depth} entries cannot hold the flushed commands")
    level = min(2, depth - 3)
    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0xF0, slot=1, coreset=0, search_space_mask=0), level=level, limit=64)
    sc.wait(3000)
    occasion(sc, cfg, 0xD1, 0)
    occasion(sc, cfg, 0xD2, 320)
    sc.read(QUEUE_STATUS, level + 2, progress=True)
    sc.flush(in_queue=level + 2)
    sc.ring(True)
    sc.sync()

    sc.say("flush of a full queue")
    sc.ring(False)
    sc.fill(Command(tag=0xF1, slot=2, coreset=0, search_space_mask=0), level=depth, limit=64)
    sc.read(QUEUE_STATUS, depth, mask=0xF, progress=True)
    sc.flush(in_queue=depth)
    sc.ring(True)
    sc.sync()
    sc.write(RING_SIZE, 6, err=0)

    sc.say("abort of a command whose one decode is in flight")
    single = Command(tag=0xE1, slot=4, coreset=0, search_space_mask=0b10, llr_base=640)
    sc.push(single, sc.image(cfg, single))
    sc.wait_llr(1)
    sc.wait(400)
    sc.abort_any(0xE1)
    sc.sync()

    sc.say("a new window tag closes an undecided window with the default decision")
    wake = wake_config(*ROUNDS[3])
    sc.power(0, 50)
    sc.configure(wake, previous=cfg)
    sc.wait_commit()
    occ = Occasions(sc)
    occ.push(wake, mask=0b00001, window=70, base=0)
    occ.push(wake, [(PS_RNTI, dict(ss=0, al=4, m=1))], mask=0b00001, window=71, last=True,
             base=200)
    sc.sync()

    sc.say("abort among the 2_6 tries, the next command of the window waits for the try")
    aborted = occ.push(wake, mask=0b00001, window=72, base=400)
    occ.push(wake, [(PS_RNTI, dict(ss=0, al=4, m=1))], mask=0b00001, window=72, last=True,
             base=600)
    sc.wait_llr(1)
    sc.wait(1200)
    sc.abort_any(aborted)
    sc.sync()
    sc.read(CLK_CTRL)
    return sc
