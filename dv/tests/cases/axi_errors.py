# Write errors: two failed bursts at once, a failed rewrite, an error behind a full ring

from plw_vectors import (AXI_DECERR, AXI_ERROR, AXI_SLVERR, CNT_OCCASIONS, CTRL,
                         CTRL_AXI_ERROR_CLEAR, INT_AXI_ERROR, INT_RING_FULL, INT_STATUS,
                         RING_WR_PTR, CommandErrors, Scenario)

RING_SIZE_LOG2 = 3
SLOTS = 1 << RING_SIZE_LOG2


def halted(sc, index, key=None, others=()):
    """Wait for the halt, then check the pointer and, as observation key, the index."""
    sc.poll(AXI_ERROR, 1, 1, cycles=50000)
    sc.wait(500)
    sc.read(RING_WR_PTR, index & 0xFFFF, progress=True)
    sc.read(INT_STATUS, INT_AXI_ERROR, mask=INT_AXI_ERROR, progress=True)
    values = [1 | (value & 0xFFFF) << 16 for value in (index,) + tuple(others)]
    if key is None:
        sc.read(AXI_ERROR, values[0], progress=True)
    else:
        sc.observe(key, AXI_ERROR, values)
    sc.write(INT_STATUS, INT_AXI_ERROR, err=0)


def clear(sc):
    sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)
    sc.read(AXI_ERROR, 0, mask=1, progress=True)


def build():
    sc = Scenario("axi_errors", seed=201)
    sc.watchdog(300000)
    sc.start(ring_size=RING_SIZE_LOG2)
    errors = CommandErrors(sc)
    errors.push(5)
    sc.sync()

    sc.say("the second and fourth of four outstanding bursts fail")
    sc.axi(b_gather=4)
    first = errors.written() + 1
    sc.axi_error(1, AXI_SLVERR)
    sc.axi_error(3, AXI_DECERR)
    errors.push(6)
    halted(sc, first, key=0, others=(first + 2,))
    clear(sc)
    sc.sync()
    sc.read(RING_WR_PTR)

    sc.say("the rewrite of a failed burst fails again")
    sc.axi(b_stall=20)
    failed = errors.written()
    sc.axi_error(0, AXI_SLVERR)
    errors.push(3)
    halted(sc, failed)
    sc.axi_error(0, AXI_SLVERR)
    clear(sc)
    sc.say("the writer halts again on the same slot")
    halted(sc, failed)
    clear(sc)
    sc.sync()
    sc.read(RING_WR_PTR)

    # The last slot that fits fails, and the record behind it needs both a free slot and the
    # clear, which come in either order
    for order in ("clear first", "reader first"):
        sc.say(f"a failed burst fills the ring, {order}")
        sc.axi()
        sc.write(INT_STATUS, INT_RING_FULL, err=0)
        sc.ring(False)
        failed = errors.written() + SLOTS - 1
        sc.axi_error(SLOTS - 1, AXI_SLVERR)
        errors.push(SLOTS + 3)
        halted(sc, failed)
        if order == "clear first":
            clear(sc)
            sc.wait(2000)
            sc.read(RING_WR_PTR, (failed + 1) & 0xFFFF, progress=True)
            sc.read(INT_STATUS, INT_RING_FULL, mask=INT_RING_FULL, progress=True)
            sc.ring(True)
        else:
            sc.ring(True)
            sc.wait(2000)
            sc.read(RING_WR_PTR, failed & 0xFFFF, progress=True)
            clear(sc)
        sc.sync()
        sc.read(RING_WR_PTR)
    sc.read(CNT_OCCASIONS)
    return sc
