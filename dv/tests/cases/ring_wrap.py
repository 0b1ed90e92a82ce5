# Ring pointers across their wrap at 65,536 slots, with a write error and a full ring there

from plw_vectors import (AXI_SLVERR, CMD0, CMD1, CMD_PUSH, CNT_OCCASIONS, CTRL,
                         CTRL_AXI_ERROR_CLEAR, INT_RING_FULL, INT_STATUS, LLR_RELEASE,
                         QUEUE_STATUS, RING_WR_PTR, Command, Scenario)

RING_SIZE_LOG2 = 6
SLOTS = 1 << RING_SIZE_LOG2
BATCH = 6
PAUSE_AT = 65500
FAILED = 0xFFFF


class Pushes:
    """Command errors (CORESET 0 is disabled after reset), one summary each."""

    def __init__(self, sc):
        self.sc = sc
        self.count = 0
        sc.write(CMD1, Command().to_registers()[1], err=0)

    def batch(self, size, pace=True):
        """Push size commands of one tag, then wait for the queue to empty when pace is set."""
        sc = self.sc
        cmd = Command(tag=(self.count // BATCH) & 0xFF, slot=self.count % 10)
        sc.write(CMD0, cmd.to_registers()[0], err=0)
        for _ in range(size):
            sc.write(CMD_PUSH, 1, err=0)
        self.count += size
        sc.drain()
        if pace:
            sc.poll(QUEUE_STATUS, 0, 0xF, cycles=20000)

    def until(self, total, pace=True):
        while self.count < total:
            self.batch(min(BATCH, total - self.count), pace)


def build():
    sc = Scenario("ring_wrap", seed=191)
    sc.watchdog(200000)
    sc.start(ring_size=RING_SIZE_LOG2)
    pushes = Pushes(sc)

    sc.say(f"{PAUSE_AT} command errors")
    step = 8192
    while pushes.count < PAUSE_AT:
        pushes.until(min(pushes.count + step, PAUSE_AT))
        sc.say(f"{pushes.count} commands pushed")
    sc.sync()
    sc.read(RING_WR_PTR)

    sc.say("the reader stops, and the burst of the slot with pointer 0xFFFF fails")
    sc.ring(False)
    sc.axi_error(FAILED - PAUSE_AT, AXI_SLVERR)
    pushes.until(FAILED + 1)
    pushes.batch(4, pace=False)
    sc.axi_halted(FAILED)
    sc.read(RING_WR_PTR, FAILED, progress=True)
    sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)

    sc.say("the writer wraps the pointer and fills the ring")
    pushes.until(PAUSE_AT + SLOTS)
    pushes.batch(BATCH, pace=False)
    full = (PAUSE_AT + SLOTS) & 0xFFFF
    sc.poll(RING_WR_PTR, full, 0xFFFF, cycles=20000)
    sc.wait(2000)
    sc.read(RING_WR_PTR, full, progress=True)
    sc.read(INT_STATUS, INT_RING_FULL, mask=INT_RING_FULL, progress=True)

    sc.say("the reader reads across the wrap")
    sc.ring(True)
    pushes.until(pushes.count + 2 * SLOTS)
    sc.sync()
    sc.read(RING_WR_PTR)
    sc.read(CNT_OCCASIONS)
    sc.read(LLR_RELEASE)
    return sc
