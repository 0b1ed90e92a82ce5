# CTRL command bits in one write, shared abort tags, aborts of hits and of wake-up commands

import copy
from itertools import combinations

from plw_vectors import (AXI_ERROR, CFG_ERROR, CNT_DECISIONS, CNT_HITS, CNT_OCCASIONS,
                         CNT_TRIALS, CTRL_ABORT, CTRL_AXI_ERROR_CLEAR, CTRL_COMMIT, CTRL_FLUSH,
                         INT_AXI_ERROR, INT_CFG_ERROR, INT_QUEUE_OVERFLOW, INT_STATUS, LLR_RELEASE,
                         QUEUE_STATUS, STATUS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg)

C_RNTI = 0x3C5A
PS_RNTI = 0x0F0F
BITS = [(CTRL_FLUSH, "flush"), (CTRL_COMMIT, "commit"), (CTRL_ABORT, "abort"),
        (CTRL_AXI_ERROR_CLEAR, "clear")]

# Three buffer regions of one 45-group occasion each, and one of an 8-group occasion
REGIONS = (0, 320, 640, 960)

# Payload sizes of class 0 taken by the successive shadow configurations
PAYLOADS = [60 + 37 * k % 80 for k in range(1, 40)]


def config(payload=100, list_size=8):
    cfg = Config(numerology=0, list_size=list_size, cell_id=600, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=1, bundle_size=6)

    # Set 0 gives a long occasion, set 1 one AL16 decode, set 2 three wake-up candidates
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b011,
                                          rnti_mask=0b01, num_candidates=[0, 4, 4, 2, 1])
    cfg.search_spaces[1] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b001,
                                          rnti_mask=0b01, num_candidates=[0, 0, 0, 0, 1])
    cfg.search_spaces[2] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                          class_mask=0b100, rnti_mask=0b10,
                                          num_candidates=[0, 0, 2, 1, 0])
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[3] = SearchSpaceCfg(enable=True, coreset=1, common=True, class_mask=0b001,
                                          rnti_mask=0b01, num_candidates=[0, 0, 1, 0, 0])
    cfg.size_classes[0].payload_size = payload
    cfg.size_classes[0].rnti_mask = 0b01
    cfg.size_classes[1].payload_size = 30
    cfg.size_classes[1].rnti_mask = 0b01
    cfg.size_classes[2].payload_size = 24
    cfg.size_classes[2].rnti_mask = 0b10
    cfg.size_classes[2].wake_position = 3
    cfg.size_classes[2].dormancy_bits = 4
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    return cfg


class Steps:
    def __init__(self, sc, cfg):
        self.sc = sc
        self.active = cfg
        self.shadow = cfg
        self.payloads = iter(PAYLOADS)
        self.slot = 0

    def command(self, tag, mask, region=0, wake=False, window=0, last=False):
        self.slot = (self.slot + 1) % 10
        coreset = 1 if mask == 0b1000 else 0
        return Command(tag=tag, slot=self.slot, coreset=coreset, search_space_mask=mask,
                       llr_base=REGIONS[region], wake_occasion=wake, window_tag=window,
                       window_last=last)

    def push(self, cmd, sends=(), cfg=None):
        """Push cmd with an image holding sends, (RNTI, where) pairs, or with none when the
        command reads nothing."""
        sc = self.sc
        cfg = cfg or self.active
        if cmd.search_space_mask == 0:
            sc.push(cmd)
            return cmd
        sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, list(sends))))
        return cmd

    def long(self, tag, region=0):
        """A noise-only occasion of 22 decodes that keeps the decoder busy."""
        return self.push(self.command(tag, 0b001, region))

    def single(self, tag, region, cfg=None):
        """One AL16 decode that carries a C-RNTI DCI."""
        return self.push(self.command(tag, 0b010, region), [(C_RNTI, dict(ss=1))], cfg)

    def shadow_to(self, cfg):
        self.sc.configure(cfg, commit=False, previous=self.shadow)
        self.shadow = cfg

    def halt_writer(self, tag):
        """Let the summary of a command error be answered with SLVERR, so that the writer
        halts before the next commands leave the queue."""
        sc = self.sc
        sc.sync()
        index = sc.model.block.ring_records
        sc.axi_error(0)
        self.push(self.command(tag, 0))
        return index

    def clear_writer(self):
        """CTRL.AXI_ERROR_CLEAR alone, with HALTED read at once and later."""
        sc = self.sc
        sc.write(INT_STATUS, INT_AXI_ERROR, err=0)
        sc.control(CTRL_AXI_ERROR_CLEAR)
        sc.read(AXI_ERROR)
        sc.wait(20)
        sc.read(AXI_ERROR)
        sc.wait(2000)
        sc.read(AXI_ERROR)

    def bits_step(self, bits, base, pending=False, bad=False):
        """Commands behind a halted writer: one decoding, one with its list built (the abort
        target), one more out of the queue and two queued (the flush targets), then one CTRL
        write with bits and one command pushed after it."""
        sc = self.sc
        names = "+".join(name for bit, name in BITS if bits & bit) or "no bit"
        what = " with a commit pending" if pending else " with a failing shadow" if bad else ""
        sc.say(f"CTRL {names}{what}")
        index = self.halt_writer(base)
        self.long(base + 1, 0)
        target = self.single(base + 2, 1)
        self.single(base + 3, 2)
        self.push(self.command(base + 4, 0b1000, 3), [(C_RNTI, dict(ss=3))])

        # Commit a marker between the two queued commands
        if pending:
            committed = config(next(self.payloads))
            self.shadow_to(committed)
            sc.commit(err=0)
            self.active = committed
        self.push(self.command(base + 5, 0))
        sc.axi_halted(index)
        sc.wait(600)
        sc.read(QUEUE_STATUS, 3 if pending else 2, progress=True)

        # Shadow that the write commits, or that fails its check
        new = config(next(self.payloads))
        if bad:
            new.list_size = 3
        self.shadow_to(new)
        sc.control(bits, tag=target.tag, in_queue=2, completed=0 if bits & CTRL_ABORT else None)
        sc.read(CFG_ERROR)
        sc.read(INT_STATUS, mask=INT_QUEUE_OVERFLOW | INT_CFG_ERROR)
        sc.write(INT_STATUS, INT_QUEUE_OVERFLOW | INT_CFG_ERROR, err=0)
        sc.read(AXI_ERROR)
        if bits & CTRL_COMMIT and not pending and not bad:
            self.active = new

        # Let the writer go on when the write did not clear it
        if not bits & CTRL_AXI_ERROR_CLEAR:
            sc.wait(300)
            sc.read(AXI_ERROR)
            self.clear_writer()
        else:
            sc.write(INT_STATUS, INT_AXI_ERROR, err=0)
        self.single(base + 6, 0)
        sc.sync()
        sc.read(STATUS)
        sc.read(CFG_ERROR)
        sc.read(LLR_RELEASE)
        for counter in (CNT_OCCASIONS, CNT_TRIALS, CNT_HITS):
            sc.read(counter)


def shared_tags(steps):
    sc = steps.sc
    sc.say("two commands share the tag, the older one has its list built")
    steps.long(0xC0, 0)
    steps.single(0xC1, 1)
    steps.single(0xC1, 2)
    sc.wait_llr(1)
    sc.wait(600)
    sc.abort(0xC1, completed=0)
    sc.sync()
    sc.read(CNT_TRIALS)


def shared_tag_running(steps):
    sc = steps.sc
    sc.say("two commands share the tag, the older one is decoding")
    steps.long(0xC2, 0)
    steps.single(0xC2, 1)
    sc.wait_llr(1)
    sc.wait(2000)
    sc.abort_any(0xC2, missed=False)
    sc.sync()
    sc.read(CNT_HITS)


def aborted_hits(steps):
    sc = steps.sc
    first = dict(ss=0, al=2, cls=0, m=0)

    # Later decodes of the command can return before the abort lands, more of them with two
    # cores, so the summary is taken from CNT_TRIALS read just before and after the abort
    sc.say("abort after the DCI record of the first decode was written")
    sc.sync()
    sc.trials_base(0)
    records = sum(len(s.records) for s in sc.segments)
    cmd = steps.push(steps.command(0xD0, 0b001, 0), [(C_RNTI, first)])
    sc.wait_records(records + 1)
    sc.poller(False)
    sc.abort_counted(cmd.tag, 0, least=1)
    sc.poller(True)
    sc.sync()

    sc.say("abort after the first decode hit while the writer is halted")
    index = steps.halt_writer(0xD1)
    sc.trials_base(1)
    cmd = steps.push(steps.command(0xD2, 0b001, 0), [(C_RNTI, first)])
    sc.axi_halted(index)
    sc.poll_trials(1, 1, cycles=20000)
    sc.poller(False)
    sc.abort_counted(cmd.tag, 1, least=1)
    sc.poller(True)
    sc.read(AXI_ERROR)
    steps.clear_writer()
    sc.sync()
    sc.read(CNT_HITS)

    sc.say("abort during the decode that would hit")
    sc.sync()
    sc.trials_base(2)
    cmd = steps.single(0xD3, 1)
    sc.wait_llr(1)
    sc.wait(300)
    sc.abort(cmd.tag, completed=0)
    sc.sync()
    sc.read_trials(2)
    sc.read(CNT_HITS)


def aborted_wake(steps):
    sc = steps.sc
    wake_hit = [(PS_RNTI, dict(ss=2, al=4, m=1))]

    sc.say("abort of the last wake-up command of an undecided window")
    steps.long(0xE0, 0)
    cmd = steps.push(steps.command(0xE1, 0b110, 1, wake=True, window=0x40, last=True),
                     [(C_RNTI, dict(ss=1))] + wake_hit)
    sc.wait_llr(1)
    sc.wait(600)
    sc.abort(cmd.tag, completed=0)
    sc.sync()
    sc.read(CNT_DECISIONS)

    sc.say("abort of a wake-up command in the middle of its window, the next one decides it")
    steps.long(0xE2, 0)
    cmd = steps.push(steps.command(0xE3, 0b100, 1, wake=True, window=0x41), wake_hit)
    steps.push(steps.command(0xE4, 0b100, 2, wake=True, window=0x41, last=True), wake_hit)
    sc.wait_llr(1)
    sc.wait(600)
    sc.abort(cmd.tag, completed=0)
    sc.sync()

    sc.say("abort of a wake-up command that decodes noise in a new window")
    sc.sync()
    cmd = steps.push(steps.command(0xE5, 0b100, 0, wake=True, window=0x42, last=True))
    sc.wait_llr(1)
    sc.wait(200)
    sc.abort_any(cmd.tag)
    sc.sync()
    sc.read(CNT_DECISIONS)


def build():
    sc = Scenario("ctrl_bits", seed=131)
    cfg = config()
    sc.start_committed(cfg, ready_percent=50)
    steps = Steps(sc, cfg)

    # Every subset of the four command bits
    base = 0x00
    for count in range(len(BITS) + 1):
        for chosen in combinations(BITS, count):
            steps.bits_step(sum(bit for bit, _ in chosen), base)
            base += 8

    # A commit that is refused does not stop the other bits
    every = CTRL_FLUSH | CTRL_COMMIT | CTRL_ABORT | CTRL_AXI_ERROR_CLEAR
    steps.bits_step(every, base, pending=True)
    steps.bits_step(CTRL_COMMIT | CTRL_ABORT, base + 8, pending=True)
    steps.bits_step(every, base + 16, bad=True)
    steps.shadow_to(copy.deepcopy(steps.active))

    shared_tags(steps)
    aborted_hits(steps)
    aborted_wake(steps)
    shared_tag_running(steps)
    return sc
