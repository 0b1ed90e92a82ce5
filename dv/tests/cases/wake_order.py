# Try order from the wake-up history: depth, move to front, size classes, merged sets, budget

from plw_vectors import (CNT_DECISIONS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg, candidates)

C_RNTI = 0x61C3
PS_RNTI = 0x2D2D

# Placements of set 0 as (aggregation level, m); each has a candidate in size classes 0 and 1
KEYS = dict(F=(1, 0), G=(1, 1), A=(2, 0), B=(2, 1), C=(2, 2), D=(4, 0), E=(4, 1))


def config(budget):
    cfg = Config(numerology=1, list_size=2, cell_id=403, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.budget = budget
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    # Set 3 repeats the AL4 candidates of set 0 in class 0, which merge into those of set 0
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b11, rnti_mask=0b10,
                                          num_candidates=[2, 3, 2, 0, 0])
    cfg.search_spaces[3] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b01, rnti_mask=0b10,
                                          num_candidates=[0, 0, 2, 0, 0])
    cfg.size_classes[0].payload_size = 24
    cfg.size_classes[0].rnti_mask = 0b11
    cfg.size_classes[0].wake_position = 3
    cfg.size_classes[0].dormancy_bits = 4
    cfg.size_classes[1].payload_size = 36
    cfg.size_classes[1].rnti_mask = 0b11
    cfg.size_classes[1].wake_position = 10
    cfg.size_classes[1].dormancy_bits = 5
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


class Windows:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.tag = 0x10
        self.window = 1

    def push(self, key=None, cls=0, mask=0b0001, ss=0, last=True, next_window=True):
        """One wake-up command with the 2_6 DCI at placement key of class cls, or none."""
        sc = self.sc
        cmd = Command(tag=self.tag, slot=self.tag % 20, coreset=0, search_space_mask=mask,
                      llr_base=128 * (self.tag % 7), wake_occasion=True,
                      window_tag=self.window, window_last=last)
        sends = []
        if key is not None:
            level, m = KEYS[key]
            sends = [sc.send(self.cfg, cmd, PS_RNTI, ss=ss, al=level, m=m, cls=cls)]
        occasion = candidates.generate(self.cfg, cmd)
        sc.say(f"window {self.window} (tag {cmd.tag:#04x}): 2_6 DCI at "
               f"{'none' if key is None else f'{key} class {cls} of set {ss}'}, "
               f"{len(occasion.decodes())} decodes")
        sc.push(cmd, sc.image(self.cfg, cmd, sends))
        self.tag = (self.tag + 1) & 0xFF
        if next_window:
            self.window = (self.window + 1) & 0xFF


def build():
    sc = Scenario("wake_order", seed=151)
    cfg = config(budget=0)
    sc.start_committed(cfg, ready_percent=60)
    w = Windows(sc, cfg)

    sc.say("four hits fill the history, a fifth evicts the oldest entry")
    for key, cls in (("E", 0), ("D", 1), ("C", 0), ("B", 1), ("A", 0)):
        w.push(key, cls)
    sc.say("the evicted placement is tried after the history, in raw order")
    w.push("G", 0)
    sc.sync()

    sc.say("a hit on an entry in the middle moves it to the front")
    w.push("B", 0)
    w.push("G", 0)
    sc.say("the oldest entry is still held after the move")
    w.push("F", 1)
    sc.sync()

    sc.say("a hit on a candidate merged from sets 0 and 3 is entered under set 0")
    w.push("E", 0, mask=0b1001)
    w.push("D", 0, mask=0b1000, ss=3)
    w.push("E", 0, mask=0b1000, ss=3)
    sc.sync()
    sc.read(CNT_TRIALS)

    sc.say("budget of two candidates")
    cfg = config(budget=2)
    sc.configure(cfg, previous=w.cfg)
    w.cfg = cfg
    for key, cls in (("D", 1), ("D", 1), ("A", 1), ("A", 1), ("D", 0), ("D", 0)):
        w.push(key, cls)
    sc.sync()
    sc.say("two commands of one window, each with its own budget")
    w.push(None, last=False, next_window=False)
    w.push("A", 0)
    w.push("D", 1, last=False, next_window=False)
    w.push("D", 1)
    sc.sync()

    sc.say("placements drawn from five keys under the budget")
    for _ in range(20):
        key = str(sc.rng.choice(list("FABDE")))
        w.push(key, int(sc.rng.integers(0, 2)))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_DECISIONS)
    return sc
