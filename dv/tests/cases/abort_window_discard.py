# Window tag reused behind the discarded 2_6 try of an aborted last command

from abort_window import progress, restore, stall
from plw_vectors import (CNT_DECISIONS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg,
                         Scenario, SearchSpaceCfg)

C_RNTI = 0x3A57
PS_RNTI = 0x1E1E

# With the learned placement alone in the history, the tries of a budget of two go to AL8 m = 1
# and then to AL8 m = 0. Neither starts on the CCE of the AL16 candidate that holds it, which
# would pass on the first half of an AL16 codeword.
LEARNED = dict(ss=0, al=8, m=1)
SECOND = dict(ss=0, al=8, m=0)

# LLR buffer region of each command of a round
BASES = dict(aborted=0, reused=256, open=512, hit=768)


class Placement:
    def __init__(self, name, position, delay, busy, normal=False, reuse_normal=False,
                 reuse_last=True, ring=False):
        self.name = name
        self.position = position
        self.delay = delay
        self.busy = busy
        self.normal = normal
        self.reuse_normal = reuse_normal
        self.reuse_last = reuse_last
        self.ring = ring


# Abort of the last command of a window, delay cycles after the first LLR read of its try at
# position 1 or 2, or after the outcome of its last normal decode, and whether a decoder core
# has work then. An outcome held behind a full ring waits in the merge, which has taken it
# from its core, so no core has work. With the current RTL an AL8 try of this configuration reads for 54 cycles and fills
# its decoder context 95 to 108 cycles after its first read, and a hit returns 955 to 1,000
# cycles after it.
PLACEMENTS = [
    Placement("first try in its fetch", 1, 10, False),
    Placement("first try after its fetch", 1, 70, False, reuse_normal=True, reuse_last=False),
    Placement("first try early in the decoder", 1, 500, True, reuse_last=False),
    Placement("first try late in the decoder", 1, 900, True, reuse_normal=True),
    Placement("second try in its fetch", 2, 10, False, reuse_normal=True),
    Placement("second try in the decoder", 2, 500, True),
    Placement("first try in the decoder behind a normal hit", 1, 300, True, normal=True,
              reuse_normal=True),
    Placement("first try holding its outcome behind a full ring", 1, 4000, False,
              reuse_normal=True, reuse_last=False, ring=True),
]


def config():
    cfg = Config(numerology=1, list_size=8, cell_id=517, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.budget = 2
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=32, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b01, rnti_mask=0b10,
                                          num_candidates=[0, 0, 0, 2, 2])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=False,
                                          class_mask=0b10, rnti_mask=0b01,
                                          num_candidates=[0, 0, 2, 0, 0])
    cfg.size_classes[0].payload_size = 100
    cfg.size_classes[0].rnti_mask = 0b10
    cfg.size_classes[0].wake_position = 3
    cfg.size_classes[0].dormancy_bits = 4
    cfg.size_classes[1].payload_size = 40
    cfg.size_classes[1].rnti_mask = 0b01
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


class Rounds:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.cfg = cfg
        self.tag = 0x40
        self.window = 0x10
        self.slot = 0

    def push(self, role, window, last, sends=(), mask=0b01):
        cmd = Command(tag=self.tag, slot=self.slot, coreset=0, search_space_mask=mask,
                      llr_base=BASES[role], wake_occasion=True, window_tag=window,
                      window_last=last)
        self.sc.push(cmd, self.sc.image(self.cfg, cmd, self.sc.pick(self.cfg, cmd, list(sends))))
        self.tag = (self.tag + 1) & 0xFF
        self.slot = (self.slot + 1) % 20
        return cmd

    def new_window(self):
        self.window = (self.window + 1) & 0xFF
        return self.window

    def learn(self):
        """Decide a window by a wake hit on the learned placement"""
        self.push("hit", self.new_window(), True, [(PS_RNTI, LEARNED)])
        self.sc.sync()

    def run(self, placement):
        sc = self.sc
        sc.say(f"abort with the {placement.name}")
        trials = sc.model.block.counters[CNT_TRIALS]
        if placement.ring:
            stall(sc, (0x10, 0x11, 0x12))

        # Send the 2_6 DCI on the try that is out when the abort lands
        window = self.new_window()
        sends = [(PS_RNTI, LEARNED if placement.position == 1 else SECOND)]
        mask = 0b01
        if placement.normal:
            sends.append((C_RNTI, dict(ss=1)))
            mask = 0b11
        aborted = self.push("aborted", window, True, sends, mask)

        # Reuse the window tag, then open a window without a hit and one with a hit on the
        # learned placement, which show the budget and the history that the abort left
        reuse = [(C_RNTI, dict(ss=1))] if placement.reuse_normal else []
        self.push("reused", window, placement.reuse_last, reuse,
                  0b11 if placement.reuse_normal else 0b01)
        self.push("open", self.new_window(), True)
        self.push("hit", self.new_window(), True, [(PS_RNTI, LEARNED)])

        # Wait for the first read of the try, or for the outcome of the last normal decode,
        # which the try follows straight into the decoder
        completed = 2 * int(placement.normal) + placement.position - 1
        if completed:
            sc.poll(CNT_TRIALS, trials + completed)
        if placement.normal:
            sc.say("last normal outcome")
        else:
            sc.wait_llr(1)
            sc.say("first LLR read of the try")
        sc.wait(placement.delay)
        if placement.ring:
            progress(sc, 0x12, 3)
        sc.abort(aborted.tag, completed=completed)
        sc.abort_work(placement.busy)
        if placement.ring:
            restore(sc)
        sc.sync()
        sc.read(CNT_TRIALS)
        sc.read(CNT_DECISIONS)


def build():
    sc = Scenario("abort_window_discard", seed=167)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)
    rounds = Rounds(sc, cfg)

    sc.say("learn the placement of the 2_6 DCI")
    rounds.learn()
    for placement in PLACEMENTS:
        rounds.run(placement)
    return sc
