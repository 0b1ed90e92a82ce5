# Wake-up mode: budget learning, windows, merged candidates, SFI-RNTI, decision queue

from plw_vectors import (CNT_DECISIONS, INT_STATUS, INT_WAKE, WAKE_CTRL, Command, Config,
                         CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg, ss_cfg)

C_RNTI = 0x5B21
PS_RNTI = 0x0F0F
SFI_RNTI = 0x00A5
BUDGET = 2


def config(budget=BUDGET, default_wake=True, wake_counts=(0, 2, 2, 1, 0)):
    cfg = Config(numerology=1, list_size=2, cell_id=88, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.budget = budget
    cfg.wake.default_wake = default_wake
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    # Set 0 carries format 2_6 (and 2_0 on the same size), set 1 is a normal UE set,
    # set 2 a normal common set that shares AL2 m = 0 with set 0
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b01, rnti_mask=0b110,
                                          num_candidates=list(wake_counts))
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=0b10, rnti_mask=0b001,
                                          num_candidates=[0, 0, 1, 1, 0])
    cfg.search_spaces[2] = SearchSpaceCfg(enable=True, coreset=0, common=True,
                                          class_mask=0b01, rnti_mask=0b001,
                                          num_candidates=[0, 1, 0, 0, 0])
    cfg.size_classes[0].payload_size = 24
    cfg.size_classes[0].rnti_mask = 0b111
    cfg.size_classes[0].wake_position = 3
    cfg.size_classes[0].dormancy_bits = 4
    cfg.size_classes[1].payload_size = 45
    cfg.size_classes[1].rnti_mask = 0b001
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=SFI_RNTI)
    return cfg


class Windows:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.tag = 0x80
        self.slot = 0
        self.room = False

    def occasion(self, window, last, sends=(), mask=0b001, wake=True, base=None, err=None):
        """One command; sends are (RNTI, where) pairs placed on free candidates, and err is
        the PSLVERR expected for the push."""
        cmd = Command(tag=self.tag, slot=self.slot, coreset=0, search_space_mask=mask,
                      llr_base=base if base is not None else 64 * (self.tag % 8),
                      wake_occasion=wake, window_tag=window, window_last=last)
        image = self.sc.image(self.cfg, cmd, self.sc.pick(self.cfg, cmd, list(sends)))
        if self.room:
            self.sc.room()
        self.sc.push(cmd, image, err=err)
        self.tag = (self.tag + 1) & 0xFF
        self.slot = (self.slot + 1) % 20
        return cmd


def build():
    sc = Scenario("wake_modes", seed=77)
    cfg = config()
    sc.start_committed(cfg, ready_percent=50)
    w = Windows(sc, cfg)
    placement = dict(ss=0, al=4, m=1)

    # Keep the pushes within the queue depth, because no stall here holds more than three
    # commands behind it
    w.room = True

    sc.say("placement beyond the budget is learned in the first window")
    w.occasion(1, True, [(PS_RNTI, placement)])
    sc.sync()
    sc.say("budget-limited window finds the learned placement first")
    w.occasion(2, True, [(PS_RNTI, placement)])
    sc.say("two occasions per window, the 2_6 DCI in the second")
    w.occasion(3, False)
    w.occasion(3, True, [(PS_RNTI, placement)])
    sc.say("back-to-back windows, the first try of each still decoding")
    w.occasion(4, False, [(PS_RNTI, placement)])
    w.occasion(4, True, [(PS_RNTI, placement)])
    w.occasion(5, True)
    w.occasion(6, False, [(PS_RNTI, dict(ss=0, al=2, m=1))])
    w.occasion(7, True, [(PS_RNTI, placement)])
    sc.sync()
    sc.read(CNT_DECISIONS)
    sc.read(INT_STATUS, INT_WAKE, mask=INT_WAKE)

    sc.say("normal candidate merged with a 2_6 candidate is searched normally")
    w.occasion(8, False, [(PS_RNTI, placement)], mask=0b101)
    w.occasion(8, True, [(C_RNTI, dict(ss=0, al=2, m=0))], mask=0b101)
    sc.say("2_0 and 2_6 on one size class: an SFI-RNTI hit makes no decision")
    w.occasion(9, True, [(SFI_RNTI, dict(ss=0, al=2, m=1)), (PS_RNTI, dict(ss=0, al=4, m=0))],
               mask=0b011)
    w.occasion(10, True, [(SFI_RNTI, placement)], mask=0b011)
    sc.say("normal command inside a window")
    w.occasion(11, False, [(C_RNTI, dict(ss=1, al=4))], mask=0b010, wake=False)
    w.occasion(11, True, [(PS_RNTI, placement)])
    sc.sync()

    sc.say("commit changing the 2_6 set while a 2_6 trial is in flight")
    changed = config(wake_counts=(0, 2, 2, 2, 0))
    w.occasion(12, True, [(PS_RNTI, placement)])
    sc.wait_llr(1)
    sc.configure(changed, previous=cfg)
    w.cfg = changed
    w.occasion(13, True, [(PS_RNTI, placement)])
    w.occasion(14, True, [(PS_RNTI, placement)])
    sc.sync()

    sc.say("decision queue full while the power controller holds ready low")
    sc.power(1)
    for window in range(15, 21):
        w.occasion(window, True, [(PS_RNTI, placement)] if window % 2 else [])
        w.occasion(window + 100, False, [(C_RNTI, dict(ss=1, al=8))], mask=0b010, wake=False)
    sc.wait(20000)
    sc.power(0, 30)
    sc.sync()
    sc.read(CNT_DECISIONS)

    sc.say("budget off and default decision without wake-up")
    sc.configure(config(budget=0, default_wake=False), previous=changed)
    w.cfg = config(budget=0, default_wake=False)
    w.occasion(30, False)
    w.occasion(30, True)
    w.occasion(31, True, [(PS_RNTI, dict(ss=0, al=8, m=0))])
    sc.say("a wake-up command with a command error still closes its window")
    sc.room()
    sc.push(Command(tag=0xE0, slot=25, coreset=0, search_space_mask=0b1, wake_occasion=True,
                    window_tag=40, window_last=True))
    sc.sync()
    sc.read(ss_cfg(0))
    sc.read(WAKE_CTRL)
    return sc
