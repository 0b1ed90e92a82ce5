# Decoder clock gating under every CLK_CTRL setting, with idle gaps between decodes

from plw_vectors import (CLK_CTRL, CNT_DECISIONS, CNT_OCCASIONS, CNT_TRIALS, Command, Config,
                         CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg)

C_RNTI = 0x2C3D
PS_RNTI = 0x0F0F
FORCE_CLOCK = 1 << 0
HOLDOFF_SHIFT = 8

# Wake-up tries are issued one at a time, each after the outcome of the one before, so the
# decoder idles while the next try is fetched and rate-recovered
WANTED = [(C_RNTI, dict(ss=1, al=1)), (C_RNTI, dict(ss=1, al=4))]


def config():
    cfg = Config(numerology=1, list_size=1, cell_id=389, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=2, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b01, rnti_mask=0b10,
                                          num_candidates=[2, 2, 1, 0, 0])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=0b10, rnti_mask=0b01,
                                          num_candidates=[1, 1, 1, 0, 0])
    cfg.size_classes[0].payload_size = 24
    cfg.size_classes[0].rnti_mask = 0b10
    cfg.size_classes[0].wake_position = 3
    cfg.size_classes[0].dormancy_bits = 2
    cfg.size_classes[1].payload_size = 57
    cfg.size_classes[1].rnti_mask = 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


def clock_ctrl(sc, force, holdoff):
    sc.say(f"CLK_CTRL: FORCE_CLOCK {force}, HOLDOFF {holdoff}")
    sc.write(CLK_CTRL, int(force) | holdoff << HOLDOFF_SHIFT, err=0)
    sc.read(CLK_CTRL)


def gate(sc, closings=0, expiries=0, reopens=0, forced=0, changes=0, scan_idle=0, scan_busy=0,
         scan_alone=0, scan_changes=0):
    """The gate must have closed, closed after a hold-off, reopened within a hold-off, stayed
    open for FORCE_CLOCK alone, seen HOLDOFF changed during a hold-off, been checked with
    test_enable_i high in idle and in busy cycles, stayed open for test_enable_i alone and seen
    test_enable_i change while the decoder had work at least this often since the last call."""
    sc.op(f"gate {closings} {expiries} {reopens} {forced} {changes} {scan_idle} {scan_busy} "
          f"{scan_alone} {scan_changes}")


def occasion(sc, cfg, tag, base, hits=2):
    """A wake-up occasion that is its own window; the 2_6 DCI is never sent, so every
    wake-up candidate is tried and the window ends with the default decision."""
    cmd = Command(tag=tag, slot=tag % 20, coreset=0, search_space_mask=0b11, llr_base=base,
                  wake_occasion=True, window_tag=tag, window_last=True)
    image = sc.image(cfg, cmd, sc.pick(cfg, cmd, WANTED[:hits], strict=False))
    sc.push(cmd, image)


def burst(sc, cfg, first, count, gap):
    """Occasions one after the other, each waited for and followed by gap idle cycles."""
    for tag in range(first, first + count):
        occasion(sc, cfg, tag, 200 * (tag % 4), hits=tag % 3)
        sc.sync()
        sc.wait(gap)


def build():
    sc = Scenario("clock_gating", seed=61)
    sc.watchdog(400000)
    cfg = config()
    sc.start(ring_size=5)
    sc.power(0, 70)
    sc.configure(cfg)
    sc.wait_commit()
    sc.read(CLK_CTRL)
    gate(sc)

    sc.say("gating off: the clock runs through every idle gap")
    clock_ctrl(sc, True, 0)
    burst(sc, cfg, 0x10, 2, 400)
    gate(sc, forced=800)

    sc.say("gating on without hold-off: the gate closes in every idle gap")
    clock_ctrl(sc, False, 0)
    burst(sc, cfg, 0x20, 3, 300)
    gate(sc, closings=15)

    sc.say("short hold-off: every idle gap outlasts it")
    clock_ctrl(sc, False, 3)
    burst(sc, cfg, 0x30, 3, 300)
    gate(sc, closings=15, expiries=15)

    sc.say("long hold-off: the gate stays open through the gaps inside an occasion")
    clock_ctrl(sc, False, 255)
    burst(sc, cfg, 0x40, 3, 600)
    gate(sc, closings=3, expiries=3, reopens=12)

    sc.say("occasions pushed back to back under the long hold-off")
    for tag in range(0x44, 0x48):
        occasion(sc, cfg, tag, 200 * (tag % 4), hits=tag % 3)
    sc.sync()
    sc.wait(600)
    gate(sc, closings=1, expiries=1, reopens=16)

    sc.say("settings changed while the gate is idle and while a hold-off runs")
    clock_ctrl(sc, True, 255)
    sc.wait(50)
    clock_ctrl(sc, False, 255)
    sc.wait(50)
    occasion(sc, cfg, 0x50, 0)
    sc.sync()
    clock_ctrl(sc, False, 0)
    sc.wait(600)
    occasion(sc, cfg, 0x51, 200)
    sc.sync()
    clock_ctrl(sc, False, 40)
    sc.wait(300)
    gate(sc, closings=3, expiries=1, forced=40, changes=1)
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)
    sc.read(CNT_DECISIONS)

    sc.say("reset with the clock forced on returns CLK_CTRL to zero")
    clock_ctrl(sc, True, 200)
    sc.reset(cycles=3)
    sc.read(CLK_CTRL)
    sc.wait(20)
    gate(sc, closings=1)
    return sc
