# Every disposition, node type and CORESET layout at every list size

from plw_vectors import (Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg,
                         candidates)

C_RNTI = 0x3D15
PS_RNTI = 0x0A0A
SI_RNTI = 0xFFFF
# Class 2 checks C-RNTI and its complement, which agree on no masked CRC bit, so a DCI
# scrambled with another RNTI passes every early check and fails only at the end
C_RNTI_COMPLEMENT = C_RNTI ^ 0xFFFF
OTHER_RNTI = 0x1234

# List size, interleaved CORESET 0 (duration, bundle, interleaver), plain CORESET 1 duration,
# and the payload of size class 3 (above 84 bits it cannot fit aggregation level 1)
ROUNDS = (
    (1, (1, 2, 6), 3, 60),
    (2, (1, 6, 2), 1, 100),
    (4, (2, 2, 3), 2, 100),
    (8, (3, 6, 6), 3, 100),
)


def config(list_size, layout, plain_duration, class3_payload):
    duration, bundle, interleaver = layout
    cfg = Config(numerology=1, list_size=list_size, cell_id=211, c_rnti=C_RNTI)
    cfg.wake.enable = True
    cfg.wake.budget = 1
    cfg.wake.default_wake = True
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=duration, interleaved=True,
                                 bundle_size=bundle, interleaver_size=interleaver,
                                 shift_index=3 * list_size)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=4, duration=plain_duration,
                                 bundle_size=6)
    sets = cfg.search_spaces
    # Set 0 carries format 2_6, set 1 every level of three classes, sets 2 and 3 are equal
    # common sets, so set 3's candidates are duplicates, set 4 puts class 0 at AL1 and AL16
    sets[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True, class_mask=0b0001,
                             rnti_mask=0b010, num_candidates=[0, 2, 2, 1, 0])
    sets[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b1110,
                             rnti_mask=0b1001, num_candidates=[1, 1, 1, 1, 1])
    sets[2] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0010,
                             rnti_mask=0b100, num_candidates=[0, 1, 1, 0, 0])
    sets[3] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0010,
                             rnti_mask=0b100, num_candidates=[0, 1, 1, 0, 0])
    sets[4] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b0001,
                             rnti_mask=0b100, num_candidates=[1, 0, 0, 0, 1])
    sets[5] = SearchSpaceCfg(enable=True, coreset=1, common=False, class_mask=0b0010,
                             rnti_mask=0b001, num_candidates=[0, 1, 1, 0, 0])
    classes = cfg.size_classes
    classes[0].payload_size, classes[0].rnti_mask = 28, 0b110
    classes[0].wake_position = 2
    classes[0].dormancy_bits = 3
    classes[1].payload_size, classes[1].rnti_mask = 45, 0b101
    classes[2].payload_size, classes[2].rnti_mask = 72, 0b1001
    classes[3].payload_size, classes[3].rnti_mask = class3_payload, 0b001
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, ps_rnti=True, value=PS_RNTI)
    cfg.rntis[2] = RntiCfg(enable=True, value=SI_RNTI)
    cfg.rntis[3] = RntiCfg(enable=True, value=C_RNTI_COMPLEMENT)
    return cfg


class Occasions:
    def __init__(self, sc):
        self.sc = sc
        self.tag = 0x40
        self.slot = 0

    def push(self, cfg, sends=(), mask=0b11111, coreset=0, window=None, last=False, base=0):
        """One command; sends are (RNTI, where) pairs placed on free candidates."""
        cmd = Command(tag=self.tag, slot=self.slot, coreset=coreset, search_space_mask=mask,
                      llr_base=base, wake_occasion=window is not None,
                      window_tag=window or 0, window_last=last)
        occasion = candidates.generate(cfg, cmd)
        self.sc.say(f"occasion {cmd.tag:#04x}: CORESET {coreset}, {occasion.raw_count} "
                    f"candidates, {len(occasion.decodes())} decodes, window {window}")
        image = self.sc.image(cfg, cmd, self.sc.pick(cfg, cmd, list(sends), strict=False))
        self.sc.push(cmd, image)
        self.tag = (self.tag + 1) & 0xFF
        self.slot = (self.slot + 1) % 20
        return cmd.tag


def build():
    sc = Scenario("cover_dispositions", seed=121)
    sc.watchdog(600000)
    sc.start(ring_size=6)
    sc.power(0, 50)
    occ = Occasions(sc)
    previous = None
    wake_hit = (PS_RNTI, dict(ss=0, al=4, m=1))
    normal_hits = [(C_RNTI, dict(ss=1, al=2, cls=2)), (SI_RNTI, dict(ss=2, al=2))]
    crc_fail = [(OTHER_RNTI, dict(ss=1, al=4, cls=2)), (OTHER_RNTI, dict(ss=1, al=1, cls=2))]

    for number, (list_size, layout, plain_duration, class3_payload) in enumerate(ROUNDS):
        window = 16 * (number + 1)
        cfg = config(list_size, layout, plain_duration, class3_payload)
        sc.say(f"list size {list_size}: interleaved CORESET of duration {layout[0]}, bundle "
               f"{layout[1]}, interleaver {layout[2]}; plain CORESET of duration {plain_duration}")
        sc.configure(cfg, previous=previous)
        sc.wait_commit()
        previous = cfg

        sc.say("a full search finds the 2_6 DCI, the rest of its window is FOUND")
        occ.push(cfg, [wake_hit] + normal_hits, window=window, last=True, base=0)
        sc.say("the learned placement is tried first, the next command of the window is WINDOW")
        occ.push(cfg, [wake_hit], window=window + 1, base=200)
        occ.push(cfg, normal_hits, window=window + 1, last=True, base=400)
        sc.say("a budget-limited window without the 2_6 DCI ends in BUDGET and the default")
        occ.push(cfg, crc_fail, window=window + 2, base=600)
        occ.push(cfg, normal_hits + crc_fail, window=window + 2, last=True, base=800)
        sc.say("plain CORESET")
        occ.push(cfg, [(C_RNTI, dict(ss=5, al=4))], mask=0b100000, coreset=1, base=0)
        sc.sync()

        sc.say("abort of a command whose list is built while an earlier one decodes")
        occ.push(cfg, mask=0b00110, base=200)
        aborted = occ.push(cfg, mask=0b00110, base=400)
        sc.wait_llr(1)
        sc.wait(1500)
        sc.abort_any(aborted)
        sc.sync()

        sc.say("abort among the 2_6 tries of a window")
        tried = occ.push(cfg, mask=0b00001, window=window + 3, last=True, base=600)
        sc.wait_llr(1)
        sc.wait(1200)
        sc.abort_any(tried)
        sc.sync()
    return sc
