# APB accesses whose setup phase falls in reset

from plw_vectors import (CFG_ERROR, CMD_PUSH, CNT_OCCASIONS, CTRL, CTRL_COMMIT, ID,
                         INT_ENABLE, INT_STATUS, QUEUE_STATUS, RING_SIZE, RING_WR_PTR, STATUS,
                         Scenario)
from traffic import config, occasion

BLOCK_ID = 0x504C5701


def build():
    sc = Scenario("reset_access", seed=231)
    sc.watchdog(400000)

    sc.say("a read whose setup phase comes with the reset")
    sc.reset_setup(4, 0)
    sc.read(ID, BLOCK_ID)
    sc.say("a write in the middle of a reset")
    sc.reset_setup(4, 2)
    sc.write(INT_ENABLE, 0x7F, err=0)
    sc.read(INT_ENABLE)
    sc.say("a push in the first cycle of the internal reset after rst_ni rises")
    sc.reset_setup(1, 1)
    sc.write(CMD_PUSH, 1, err=0)
    sc.ring(True)
    sc.poller(True)
    sc.sync()
    sc.poller(False)
    sc.read(RING_WR_PTR)
    sc.read(CNT_OCCASIONS)
    sc.say("an unmapped write in the last cycle of the internal reset")
    sc.reset_setup(3, 4)
    sc.write(0x0FC, 0xFFFFFFFF, err=1)
    sc.read(QUEUE_STATUS)
    sc.say("a commit that fails its check, started in reset")
    sc.reset_setup(2, 1)
    sc.write(CTRL, CTRL_COMMIT, err=0)
    sc.read(CFG_ERROR)
    sc.read(INT_STATUS)
    sc.say("a ring write started in reset")
    sc.reset_setup(2, 3)
    sc.write(RING_SIZE, 4, err=0)
    sc.read(RING_SIZE)

    sc.say("a reset during a decode, and a push started in it")
    sc.start(ring_size=4)
    cfg = config(list_size=2)
    sc.configure(cfg)
    sc.wait_commit()
    for tag, slot in ((1, 3), (2, 4), (3, 5)):
        occasion(sc, cfg, tag, slot, 200 * (tag - 1))
    sc.wait_llr(1)
    sc.wait(700)
    sc.reset_setup(2, 2, prefix=True)
    sc.write(CMD_PUSH, 1, err=0)
    sc.ring(True)
    sc.poller(True)
    sc.sync()
    sc.poller(False)
    sc.read(STATUS)
    sc.read(CNT_OCCASIONS)
    return sc
