# Interrupt events of the ring writer and the queue

from plw_vectors import (AXI_ERROR, AXI_SLVERR, CFG_ERROR, CTRL, CTRL_AXI_ERROR_CLEAR,
                         CTRL_COMMIT, INT_CFG_ERROR, INT_ENABLE, INT_OCC_DONE, INT_QUEUE_OVERFLOW,
                         INT_RING_FULL, INT_STATUS, QUEUE_STATUS, RING_SIZE, RING_WR_PTR, Command,
                         CommandErrors, Scenario)

# The model does not predict RING_FULL. By the interface specification (Report ring), the
# writer sets it when it starts to wait for a free slot, so a clear during the wait holds until
# the next wait begins.
RING_FULL_AFTER_CLEAR = 0


def ring_full_event(sc, errors):
    sc.say("RING_FULL cleared while the writer waits on a ring of one slot")
    sc.ring(False)
    sc.poller(True)
    sc.write(INT_ENABLE, INT_RING_FULL, err=0)
    errors.push(2)
    sc.poll(INT_STATUS, INT_RING_FULL, INT_RING_FULL, cycles=20000)
    sc.irq(1)
    sc.write(INT_STATUS, INT_RING_FULL, err=0)
    sc.wait(100)
    sc.read(RING_WR_PTR)
    sc.read(INT_STATUS, RING_FULL_AFTER_CLEAR, mask=INT_RING_FULL, progress=True)
    sc.irq(RING_FULL_AFTER_CLEAR)

    sc.say("the reader frees the slot, and no wait follows")
    sc.ring(True)
    sc.sync()
    sc.read(RING_WR_PTR)
    sc.read(INT_STATUS, RING_FULL_AFTER_CLEAR, mask=INT_RING_FULL, progress=True)

    sc.say("the next wait sets RING_FULL again")
    sc.ring(False)
    errors.push(2)
    sc.poll(INT_STATUS, INT_RING_FULL, INT_RING_FULL, cycles=20000)
    sc.ring(True)
    sc.sync()
    sc.write(INT_STATUS, 0x7F, err=0)
    sc.irq(0)


def occ_done_halted(sc, errors):
    sc.say("OCC_DONE stays clear while the pointer waits at a failed slot")
    sc.write(RING_SIZE, 3, err=0)
    sc.write(INT_ENABLE, INT_OCC_DONE, err=0)
    errors.push(2)
    sc.sync()
    sc.write(INT_STATUS, INT_OCC_DONE, err=0)
    sc.read(INT_STATUS, mask=INT_OCC_DONE)

    # Hold four responses back, so that the later summaries are answered OKAY after the error
    sc.axi(b_gather=4)
    failed = sc.model.block.ring_records
    sc.axi_error(0, AXI_SLVERR)
    errors.push(4)
    sc.axi_halted(failed, cycles=20000)
    sc.wait(500)
    sc.read(RING_WR_PTR)
    sc.read(INT_STATUS, mask=INT_OCC_DONE)
    sc.irq()

    sc.say("the clear lets the pointer pass the summaries")
    sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)
    sc.read(AXI_ERROR, mask=1)
    sc.sync()
    sc.read(RING_WR_PTR)
    sc.read(INT_STATUS, mask=INT_OCC_DONE)
    sc.irq()
    sc.axi()
    sc.write(INT_STATUS, 0x7F, err=0)


def commit_into_full_queue(sc):
    sc.say("a commit refused by a full queue sets QUEUE_OVERFLOW")
    depth = sc.queue_depth
    sc.write(INT_ENABLE, INT_QUEUE_OVERFLOW, err=0)

    # Fail the check of the reset shadow (list size 0), so that CFG_ERROR holds a code
    sc.write(CTRL, CTRL_COMMIT, err=0)
    sc.read(CFG_ERROR)

    sc.write(RING_SIZE, 1, err=0)
    sc.ring(False)
    sc.fill(Command(tag=0x40, slot=1), level=depth, limit=64)
    sc.wait(3000)
    sc.read(QUEUE_STATUS, depth, progress=True)
    sc.write(INT_STATUS, 0xFFFFFFFF, err=0)
    sc.read(INT_STATUS, mask=INT_QUEUE_OVERFLOW | INT_CFG_ERROR)
    sc.irq()
    sc.write(CTRL, CTRL_COMMIT, err=1)
    sc.read(INT_STATUS, mask=INT_QUEUE_OVERFLOW | INT_CFG_ERROR)
    sc.read(CFG_ERROR)
    sc.irq()
    sc.read(QUEUE_STATUS, depth, progress=True)

    sc.ring(True)
    sc.sync()
    sc.write(INT_STATUS, 0x7F, err=0)


def build():
    sc = Scenario("interrupt_events", seed=211)
    sc.watchdog(100000)
    errors = CommandErrors(sc)
    ring_full_event(sc, errors)
    occ_done_halted(sc, errors)
    commit_into_full_queue(sc)
    return sc
