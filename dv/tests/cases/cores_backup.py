# A full ring and a held power decision back up both cores

from plw_vectors import (CNT_DECISIONS, INT_RING_FULL, INT_STATUS, RING_WR_PTR, Command, Config,
                         CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg)
from cross_carrier import placed

C_RNTI = 0x2A2A
PS_RNTI = 0x0B0E
SET_WAKE = 0
SET_NORMAL = 1
RING_SIZE_LOG2 = 3
SLOTS = 1 << RING_SIZE_LOG2
DECISION_QUEUE = 4

# Cycles that software stops reading, long enough for every trial in flight to finish
PAUSE = 40000


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=71, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=1, bundle_size=6)
    cfg.search_spaces[SET_WAKE] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                                 wake_up=True, class_mask=1 << 0,
                                                 rnti_mask=0b10, num_candidates=[0, 2, 2, 1, 0])
    cfg.search_spaces[SET_NORMAL] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                                   class_mask=1 << 1, rnti_mask=0b01,
                                                   num_candidates=[0, 2, 2, 2, 1])
    cfg.size_classes[0].payload_size, cfg.size_classes[0].rnti_mask = 24, 0b10
    cfg.size_classes[0].wake_position, cfg.size_classes[0].dormancy_bits = 2, 5
    cfg.size_classes[1].payload_size, cfg.size_classes[1].rnti_mask = 60, 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


class Occasions:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.tag = 0x60

    def push(self, wake, hit):
        """A command with seven normal trials and three DCIs, and in a wake-up occasion a window
        of its own that a 2_6 DCI or the default decides."""
        wanted = []
        mask = 1 << SET_NORMAL
        if wake:
            mask |= 1 << SET_WAKE
            if hit:
                wanted.append((PS_RNTI, dict(ss=SET_WAKE)))
        wanted += [(C_RNTI, dict(ss=SET_NORMAL, al=al)) for al in (2, 4, 8)]
        cmd, sends = placed(self.sc, self.cfg, lambda slot: Command(
            tag=self.tag, slot=slot, coreset=0, search_space_mask=mask,
            llr_base=(self.tag % 3) * 320, wake_occasion=wake, window_tag=self.tag,
            window_last=True), wanted, [(self.tag + k) % 10 for k in range(10)])
        self.sc.push(cmd, self.sc.image(self.cfg, cmd, sends))
        self.tag += 1


def build():
    sc = Scenario("cores_backup", seed=1404)
    cfg = config()
    sc.watchdog(300000)
    sc.start(ring_size=RING_SIZE_LOG2)
    sc.power(2)
    sc.configure(cfg)
    sc.wait_commit()
    occasions = Occasions(sc, cfg)

    sc.say("software stops reading, so the ring fills and the trials back up")
    sc.ring_pause(PAUSE)
    for _ in range(5):
        occasions.push(False, False)
    sc.poll(RING_WR_PTR, SLOTS, 0xFFFF, cycles=PAUSE // 2)
    sc.wait(PAUSE // 4)
    sc.read(RING_WR_PTR, SLOTS, 0xFFFF, progress=True)
    sc.read(INT_STATUS, INT_RING_FULL, INT_RING_FULL, progress=True)
    sc.sync()

    sc.say("the power controller holds ready low, so the decision queue fills")
    sc.drain()
    decisions = sc.model.block.counters[CNT_DECISIONS]
    sc.power(1)
    for number in range(DECISION_QUEUE + 2):
        occasions.push(True, number % 2 == 0)
    sc.poll(CNT_DECISIONS, decisions + DECISION_QUEUE, cycles=PAUSE // 2)
    sc.wait(PAUSE // 4)
    sc.read(CNT_DECISIONS, decisions + DECISION_QUEUE, progress=True)
    sc.power(0, 20)
    sc.sync()

    sc.say("both at once: a full ring and a held decision")
    sc.power(1)
    sc.ring_pause(PAUSE)
    for number in range(6):
        occasions.push(number % 2 == 1, number % 4 == 1)
    sc.wait(PAUSE // 2)
    sc.power(0, 50)
    sc.sync()
    sc.read(CNT_DECISIONS)
    return sc
