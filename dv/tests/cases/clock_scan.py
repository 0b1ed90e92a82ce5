# Decoder clock held open by test_enable_i, idle and busy, under every CLK_CTRL setting

from clock_gating import burst, clock_ctrl, config, gate, occasion
from plw_vectors import CLK_CTRL, CNT_OCCASIONS, CNT_TRIALS, Scenario

GAP = 300
LONG_GAP = 600
HOLDOFF_LONG = 255
TOGGLES = 12
TOGGLE_STEP = 257


def build():
    sc = Scenario("clock_scan", seed=67)
    sc.watchdog(400000)

    # Allow one cycle less than the wait, because a gate step can run at the clock edge that
    # ends the wait before the checker has counted that edge's cycle
    sc.say("test_enable_i high before any configuration or traffic")
    sc.scan(True)
    sc.wait(GAP)
    gate(sc, scan_idle=GAP - 1, scan_alone=GAP - 1)

    cfg = config()
    sc.start(ring_size=5)
    sc.power(0, 70)
    sc.configure(cfg)
    sc.wait_commit()
    sc.read(CLK_CTRL, 0)

    sc.say("gating on without hold-off: test_enable_i alone holds the clock through every gap")
    burst(sc, cfg, 0x60, 3, GAP)
    gate(sc, scan_idle=3 * GAP, scan_busy=3, scan_alone=3 * GAP)

    sc.say("short hold-off under test_enable_i")
    clock_ctrl(sc, False, 3)
    burst(sc, cfg, 0x64, 3, GAP)
    gate(sc, scan_idle=3 * GAP, scan_busy=3, scan_alone=3 * (GAP - 3))

    sc.say("long hold-off under test_enable_i, the gaps outlast it")
    clock_ctrl(sc, False, HOLDOFF_LONG)
    burst(sc, cfg, 0x68, 2, LONG_GAP)
    gate(sc, scan_idle=2 * LONG_GAP, scan_busy=2, scan_alone=2 * (LONG_GAP - HOLDOFF_LONG))

    sc.say("gating off under test_enable_i")
    clock_ctrl(sc, True, 0)
    burst(sc, cfg, 0x6C, 2, GAP)
    gate(sc, forced=2 * GAP, scan_idle=2 * GAP, scan_busy=2)

    sc.say("test_enable_i low in an idle gap without hold-off: the gate closes at once")
    clock_ctrl(sc, False, 0)
    sc.wait(50)
    sc.scan(False)
    sc.wait(50)
    gate(sc, closings=1, scan_idle=50, scan_alone=50)

    sc.say("test_enable_i high in an idle gap with the gate closed, then low during a hold-off")
    sc.scan(True)
    sc.wait(50)
    clock_ctrl(sc, False, HOLDOFF_LONG)
    occasion(sc, cfg, 0x70, 0)
    sc.sync()
    sc.scan(False)
    sc.wait(LONG_GAP)
    gate(sc, closings=1, expiries=1, scan_idle=50, scan_busy=1, scan_alone=50)

    # Toggle at a fixed step through each occasion, so that some of the changes land on
    # decodes and some between them, without tying the case to the decoder's schedule
    sc.say("test_enable_i toggled while occasions decode, without hold-off")
    clock_ctrl(sc, False, 0)
    for tag, base in ((0x71, 200), (0x72, 400)):
        occasion(sc, cfg, tag, base)
        for toggle in range(TOGGLES):
            sc.wait(TOGGLE_STEP)
            sc.scan(toggle % 2 == 0)
        sc.sync()
        sc.wait(GAP)
    gate(sc, closings=2, scan_idle=1, scan_busy=1, scan_alone=1, scan_changes=4)
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)

    sc.say("reset with test_enable_i high and the clock forced on")
    sc.scan(True)
    clock_ctrl(sc, True, 200)
    sc.reset(cycles=3)
    sc.read(CLK_CTRL, 0)
    sc.wait(GAP)
    gate(sc, scan_idle=GAP - 1, scan_alone=GAP - 1)

    sc.say("test_enable_i low again: gating with a short hold-off closes in every gap")
    sc.start(ring_size=5)
    sc.configure(cfg)
    sc.wait_commit()
    sc.scan(False)
    clock_ctrl(sc, False, 3)
    burst(sc, cfg, 0x74, 3, GAP)
    gate(sc, closings=3, expiries=3)
    sc.read(CNT_OCCASIONS)
    return sc
