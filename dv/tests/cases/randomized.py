# Random configurations and traffic from one seed

import numpy as np

from plw_vectors import (AXI_DECERR, AXI_ERROR, AXI_SLVERR, CLK_CTRL, CNT_DECISIONS, CNT_HITS,
                         CNT_OCCASIONS, CNT_TRIALS, CTRL, CTRL_AXI_ERROR_CLEAR, INT_AXI_ERROR,
                         INT_ENABLE, INT_RING_FULL, INT_STATUS, LLR_RELEASE, QUEUE_STATUS,
                         RING_BASE, RING_SIZE, RING_WR_PTR, STATUS, CellCfg, ClassCfg, Command,
                         Config, CoresetCfg, FieldCfg, RntiCfg, Scenario, SearchSpaceCfg,
                         SsCellCfg, WakeCfg, candidates, polar)
from plw_model.block import check_config

# Estimated simulation cycles per seed, from a rough decode cost in cycles for mother code N
# and list size L that was fitted to the top-level runs
CYCLE_BUDGET = 240000
QUEUE_ENTRIES = 6
SIGMAS = (0.05, 0.25, 0.4, 0.55, 0.7, 0.9)
INT_PREDICTED = 0x4F
DISPOSITIONS = ("HIT", "CRC_FAIL", "EARLY_STOP", "DUPLICATE", "INFEASIBLE", "FOUND", "BUDGET",
                "WINDOW", "ABORTED")


def decode_cycles(N, L):
    return 150 + N * (0.35 + 0.2 * L)


class Draw:
    def __init__(self, sc, seed):
        self.sc = sc
        self.rng = sc.rng
        self.seed = seed
        self.cfg = None
        self.tag = int(self.rng.integers(0, 256))
        self.window = int(self.rng.integers(0, 256))
        self.entries = 0
        self.cycles = 0
        self.counts_known = True
        self.trials_known = True
        self.pointer_known = True
        self.placement = None
        self.events = dict(occasions=0, command_errors=0, commits=0, aborts=0, flushes=0,
                           flushed=0, axi_errors=0, ring_pauses=0, power_holds=0,
                           one_core_commits=0, cross_carrier_commands=0)

    # Helpers
    def chance(self, p):
        return bool(self.rng.random() < p)

    def integer(self, low, high):
        """Uniform integer from low to high inclusive."""
        return int(self.rng.integers(low, high + 1))

    def choice(self, items):
        return items[int(self.rng.integers(len(items)))]

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    # Configuration
    def coreset(self):
        duration = self.integer(1, 3)
        groups = 45 if self.chance(0.15) else self.integer(1, 45)
        scrambling = dict(scrambling_id_valid=self.chance(0.5),
                          scrambling_id=self.integer(0, 0xFFFF))
        if self.chance(0.4):
            return CoresetCfg(enable=True, num_groups=groups, duration=duration, bundle_size=6,
                              **scrambling)
        bundle = self.choice([2, 6] if duration < 3 else [3, 6])
        size = self.choice([2, 3, 6])
        fits = [g for g in range(1, 46) if (6 * g * duration) % (bundle * size) == 0]
        if groups not in fits:
            groups = 45 if 45 in fits and self.chance(0.2) else self.choice(fits)
        return CoresetCfg(enable=True, num_groups=groups, duration=duration, interleaved=True,
                          bundle_size=bundle, interleaver_size=size,
                          shift_index=self.integer(0, 274), **scrambling)

    def payload_size(self):
        pick = self.rng.random()
        if pick < 0.25:
            return self.integer(12, 16)
        if pick < 0.35:
            return self.integer(136, 140)
        return self.integer(12, 140)

    def counts(self):
        wide = self.chance(0.2)
        counts = [self.choice([0, 1, 2, 3, 4, 5, 6, 7, 8] if wide else [0, 0, 0, 1, 1, 2])
                  for _ in range(5)]
        if not any(counts):
            counts[self.integer(0, 4)] = self.integer(1, 2)
        return counts

    def subset(self, bits, at_least_one=True):
        mask = 0
        for b in bits:
            if self.chance(0.5):
                mask |= 1 << b
        if at_least_one and not mask and bits:
            mask = 1 << self.choice(list(bits))
        return mask

    def config(self):
        """A configuration drawn from the whole space that passes the commit checks."""
        while True:
            cfg = self.config_once()
            code, index = check_config(cfg)
            if code == 0:
                return cfg
            print(f"seed {self.seed}: drawn configuration fails check {code} at {index}, "
                  "drawn again")

    def size_class(self, entries):
        size = self.payload_size()
        fields = []
        for _ in range(4):
            width = self.integer(0, min(32, size))
            fields.append(FieldCfg(self.integer(0, size - width), width))
        dormancy = self.integer(0, min(5, size - 1))
        cif = self.chance(0.4)
        return ClassCfg(payload_size=size, rnti_mask=self.subset(entries), fields=fields,
                        wake_position=self.integer(0, size - 1 - dormancy),
                        dormancy_bits=dormancy, cif_valid=cif,
                        cif_position=self.integer(0, size - 3) if cif else 0)

    def class_subset(self, classes):
        """Mostly one to four classes, as one serving cell uses"""
        if self.chance(0.8):
            count = self.integer(1, min(4, classes))
            return sum(1 << int(c) for c in self.rng.choice(classes, size=count, replace=False))
        return self.subset(range(classes))

    @staticmethod
    def monitors(ss, c):
        return any(ss.entry(e)[0] and ss.entry(e)[2] >> c & 1 for e in range(4))

    def cores(self):
        return self.choice([1, 2, 2]) if self.sc.dec_cores == 2 else 1

    def config_once(self):
        rng = self.rng
        cfg = Config(numerology=self.integer(0, 3), list_size=self.choice([1, 2, 4, 8]),
                     cell_id=self.integer(0, 1007), c_rnti=self.integer(1, 0xFFEF),
                     cores=self.cores())
        count = self.choice([1, 1, 2, 2, 3])
        for p in sorted(rng.choice(3, size=count, replace=False)):
            cfg.coresets[int(p)] = self.coreset()
        coresets = [p for p in range(3) if cfg.coresets[p].enable]

        # RNTI entries, sometimes at scattered places, an occasional disabled one among them
        rntis = self.integer(1, 8)
        values = rng.choice(np.arange(1, 0x10000), size=rntis, replace=False)
        entries = list(range(rntis))
        if self.chance(0.3):
            entries = sorted(int(r) for r in rng.choice(8, size=rntis, replace=False))
        for r, value in zip(entries, values):
            cfg.rntis[r] = RntiCfg(enable=True, value=int(value))
        free = [r for r in range(8) if r not in entries]
        disabled = self.choice(free) if free and self.chance(0.2) else None
        if disabled is not None:
            cfg.rntis[disabled] = RntiCfg(enable=False, ps_rnti=self.chance(0.3),
                                          value=self.integer(1, 0xFFFF))
        wake = self.chance(0.5)
        ps_entry = self.choice(entries) if wake else None
        if wake:
            cfg.rntis[ps_entry].ps_rnti = True
            cfg.wake = WakeCfg(enable=self.chance(0.9), budget=self.choice([0, 1, 2, 3, 8]),
                               default_wake=self.chance(0.5))

        # Size classes, four per serving cell at most, some with a carrier indicator
        classes = self.choice([4, 4, 6, 8, 12, 16])
        for c in range(classes):
            cfg.size_classes[c] = self.size_class(entries)

        # Scheduled cells with distinct n_CI, in about half of the configurations
        cells = self.integer(1, 3) if self.chance(0.5) else 0
        n_cis = [int(n) for n in rng.choice(np.arange(1, 8), size=3, replace=False)]
        for c in sorted(int(c) for c in rng.choice(np.arange(1, 4), size=cells, replace=False)):
            cfg.cells[c] = CellCfg(configured=True, n_ci=n_cis[c - 1])
        configured = [c for c in range(1, 4) if cfg.cells[c].configured]

        # Search space sets, at least one on every CORESET
        sets = self.integer(len(coresets), 10)
        chosen = sorted(rng.choice(10, size=sets, replace=False))
        for n, s in enumerate(chosen):
            s = int(s)
            coreset = coresets[n] if n < len(coresets) else self.choice(coresets)
            ss = SearchSpaceCfg(enable=True, coreset=coreset, common=self.chance(0.45),
                                class_mask=self.class_subset(classes),
                                rnti_mask=self.subset(entries), num_candidates=self.counts())
            if wake and self.chance(0.35):
                ss.wake_up = True
                ss.rnti_mask |= 1 << ps_entry

            # Cross-carrier entries of UE-specific sets for some of the scheduled cells. A
            # wake-up set gets none, because the commit refuses them.
            if not ss.common and not ss.wake_up:
                for c in configured:
                    if self.chance(0.6):
                        ss.cells[c] = SsCellCfg(configured=True,
                                                class_mask=self.class_subset(classes),
                                                num_candidates=self.counts())
            for c in range(classes):
                cls = cfg.size_classes[c]
                if (self.monitors(ss, c) and not ss.rnti_mask & cls.rnti_mask):
                    ss.rnti_mask |= 1 << self.choice([r for r in entries if cls.rnti_mask >> r & 1])
            cfg.search_spaces[s] = ss
        if wake and not any(ss.wake_up for ss in cfg.search_spaces):
            ss = cfg.search_spaces[int(self.choice(chosen))]
            ss.wake_up = True
            ss.rnti_mask |= 1 << ps_entry
            ss.cells = [SsCellCfg() for _ in range(4)]
        if wake:
            for ss in cfg.search_spaces:
                if ss.wake_up:
                    for c in range(classes):
                        if self.monitors(ss, c):
                            cfg.size_classes[c].rnti_mask |= 1 << ps_entry

        # Point some masks at the disabled entry, which no check or match may count
        if disabled is not None:
            for item in [ss for ss in cfg.search_spaces if ss.enable] + list(cfg.size_classes):
                if self.chance(0.3):
                    item.rnti_mask |= 1 << disabled
        return cfg

    def mutate(self, cfg):
        """A small change of cfg that still passes the commit checks."""
        for _ in range(20):
            new = cfg.copy()
            kind = self.integer(0, 6)
            if kind == 0:
                new.list_size = self.choice([1, 2, 4, 8])
            elif kind == 1:
                cls = new.size_classes[self.choice(
                    [c for c, cls in enumerate(new.size_classes) if cls.payload_size])]
                size = self.payload_size()
                widths = [min(f.width, size) for f in cls.fields]
                cls.payload_size = size
                cls.fields = [FieldCfg(min(f.offset, size - width), width)
                              for f, width in zip(cls.fields, widths)]
                cls.dormancy_bits = min(cls.dormancy_bits, size - 1)
                cls.wake_position = min(cls.wake_position, size - 1 - cls.dormancy_bits)
            elif kind == 2:
                sets = [ss for ss in new.search_spaces if ss.enable]
                self.choice(sets).num_candidates = self.counts()
            elif kind == 3:
                new.wake.budget = self.choice([0, 1, 2, 3])
                new.wake.default_wake = not new.wake.default_wake
            elif kind == 4:
                new.cores = self.cores()
            elif kind == 5:
                # Move the n_CI of a scheduled cell, or its cross-carrier entry of one set
                configured = [c for c in range(1, 4) if new.cells[c].configured]
                if not configured:
                    continue
                c = self.choice(configured)
                entries = [ss for ss in new.search_spaces if ss.enable and ss.cells[c].configured]
                if entries and self.chance(0.5):
                    self.choice(entries).cells[c].num_candidates = self.counts()
                else:
                    new.cells[c].n_ci = self.integer(1, 7)
            else:
                new.numerology = self.integer(0, 3)
                new.c_rnti = self.integer(1, 0xFFEF)
            if check_config(new)[0] == 0:
                return new
        return cfg

    def describe(self, cfg):
        sets = [s for s, ss in enumerate(cfg.search_spaces) if ss.enable]
        coresets = []
        for p, cs in enumerate(cfg.coresets):
            if cs.enable:
                kind = (f"interleaved L={cs.bundle_size} R={cs.interleaver_size} "
                        f"shift {cs.shift_index}" if cs.interleaved else "non-interleaved")
                coresets.append(f"{p}: {cs.num_groups} groups x {cs.duration} {kind}")
        sizes = [cls.payload_size for cls in cfg.size_classes if cls.payload_size]
        rntis = sum(1 for r in cfg.rntis if r.enable)
        cells = [f"{c}: n_CI {cfg.cells[c].n_ci}" for c in range(1, 4) if cfg.cells[c].configured]
        cross = sum(1 for ss in cfg.search_spaces if ss.enable
                    for c in range(1, 4) if ss.cells[c].configured)
        self.sc.say(f"configuration: {15 << cfg.numerology} kHz, list {cfg.list_size}, "
                    f"{cfg.cores} cores, CORESETs [{'; '.join(coresets)}], sets {sets}, sizes "
                    f"{sizes}, {rntis} RNTIs, wake {'on' if cfg.wake.enable else 'off'}, cells "
                    f"[{'; '.join(cells)}], {cross} cross-carrier entries")

    def commit(self, cfg=None, wait=True):
        sc = self.sc
        new = cfg or (self.mutate(self.cfg) if self.cfg and self.chance(0.5) else self.config())
        self.describe(new)
        if new.cores == 1:
            self.events["one_core_commits"] += 1

        # Write the shadow while the last commit may still wait in the queue, then commit
        sc.configure(new, commit=False, previous=self.cfg)
        if wait:
            sc.wait_commit()
        sc.commit()
        self.cfg = new
        places = [(s, j, m) for s, ss in enumerate(new.search_spaces) if ss.enable and ss.wake_up
                  for j in range(5) for m in range(ss.num_candidates[j])]
        self.placement = self.choice(places) if places else None
        self.entries += 1
        self.events["commits"] += 1

    # Occasions
    def command(self, wake_ok=True):
        cfg = self.cfg
        coresets = [p for p in range(3) if cfg.coresets[p].enable]
        wake_sets = [s for s, ss in enumerate(cfg.search_spaces) if ss.enable and ss.wake_up]
        wake_first = wake_ok and cfg.wake.enable and bool(wake_sets) and self.chance(0.6)
        if wake_first:
            coreset = cfg.search_spaces[self.choice(wake_sets)].coreset
        else:
            coreset = self.choice(coresets)
        sets = [s for s, ss in enumerate(cfg.search_spaces) if ss.enable and ss.coreset == coreset]
        mask = self.subset(sets)
        if wake_first:
            mask |= 1 << self.choice([s for s in wake_sets if s in sets])
        cs = cfg.coresets[coreset]
        room = 1024 - cs.duration * cs.row_stride
        wake = wake_first or wake_ok and self.chance(0.3) and any(
            cfg.search_spaces[s].wake_up for s in sets)
        if wake and self.chance(0.5):
            self.window = (self.window + 1) & 0xFF
        # Monitor the scheduling cell and some of the scheduled cells, or the scheduled cells
        # alone now and then
        configured = [c for c in range(1, 4) if cfg.cells[c].configured]
        cell_mask = 1 | self.subset(configured, at_least_one=False)
        if configured and self.chance(0.15):
            cell_mask = self.subset(configured)
        cmd = Command(tag=self.next_tag(), slot=self.integer(0, (10 << cfg.numerology) - 1),
                      coreset=coreset, search_space_mask=mask, cell_mask=cell_mask,
                      llr_base=self.integer(0, room), wake_occasion=wake, window_tag=self.window,
                      window_last=wake and self.chance(0.5))

        # Keep most occasions short; drop cells and sets while the list is too long, and let
        # some go past the limits of a command
        cap = 64 if self.chance(0.1) else 24
        while True:
            occasion = candidates.generate(cfg, cmd)
            long = occasion.status == "OK" and len(occasion.decodes()) > cap
            limit = occasion.status != "OK" and occasion.error in (6, 7)
            if not (long or limit and self.chance(0.85)):
                break
            cells = [c for c in range(4) if cmd.cell_mask >> c & 1]
            masked = [s for s in sets if cmd.search_space_mask >> s & 1]
            if len(cells) > 1 and self.chance(0.5):
                cmd.cell_mask &= ~(1 << self.choice(cells))
            elif len(masked) > 1:
                cmd.search_space_mask &= ~(1 << self.choice(masked))
            else:
                break
        return cmd

    def command_error(self):
        """A command that fails one of its checks."""
        cfg = self.cfg
        kind = self.integer(0, 4)
        cmd = Command(tag=self.next_tag(), slot=self.integer(0, (10 << cfg.numerology) - 1))
        disabled = [p for p in range(4) if p == 3 or not cfg.coresets[p].enable]
        enabled = [p for p in range(3) if cfg.coresets[p].enable]
        cmd.coreset = self.choice(enabled)
        cmd.search_space_mask = 1 << self.integer(0, 9)
        if kind == 0:
            cmd.coreset = self.choice(disabled)
        elif kind == 1:
            cmd.slot = self.integer(10 << cfg.numerology, 127)
        elif kind == 2:
            cmd.search_space_mask = 0
        elif kind == 3:
            # An empty cell mask, or one that names a cell entry that is not configured
            unconfigured = [c for c in range(1, 4) if not cfg.cells[c].configured]
            cmd.cell_mask = 1 << self.choice(unconfigured) if unconfigured and self.chance(0.7) else 0
        else:
            cs = cfg.coresets[cmd.coreset]
            cmd.llr_base = self.integer(1024 - cs.duration * cs.row_stride + 1, 1023)

        # Let some of them take part in the wake-up windows
        if cfg.wake.enable and self.chance(0.3):
            if self.chance(0.5):
                self.window = (self.window + 1) & 0xFF
            cmd.wake_occasion = True
            cmd.window_tag = self.window
            cmd.window_last = self.chance(0.5)
        return cmd

    def sends(self, cmd, occasion):
        """(raw index, payload, RNTI value) of the DCIs placed in an occasion."""
        cfg = self.cfg
        decodes = occasion.decodes()
        order = [int(i) for i in self.rng.permutation(len(decodes))]
        wanted = self.choice([0, 1, 1, 2, 2, 3, 4])

        # Most wake-up occasions carry a 2_6 DCI, usually at the placement of the configuration
        wake = [i for i in order if decodes[i].wake]
        wake_first = bool(wake) and self.chance(0.7)
        if wake_first:
            usual = [i for i in wake if (decodes[i].ss_idx, decodes[i].al_log2, decodes[i].m)
                     == self.placement]
            first = usual[0] if usual and self.chance(0.7) else wake[0]
            order.remove(first)
            order.insert(0, first)
            wanted = max(wanted, 1)
        used = set()
        sends = []
        for i in order:
            if len(sends) >= wanted:
                break
            cand = decodes[i]
            span = set(range(cand.first_cce, cand.first_cce + cand.level))
            if span & used:
                continue
            used |= span
            entries = [r for r in range(8) if cand.rnti_mask >> r & 1]
            ps = [r for r in entries if cfg.rntis[r].ps_rnti]
            values = [cfg.rntis[r].value for r in entries]
            if len(set(values)) > 1 and self.chance(0.2):
                # Agree with every RNTI of the candidate where they agree, so the early checks
                # pass and only the final CRC fails
                agree = 0xFFFF
                for other in values[1:]:
                    agree &= ~(values[0] ^ other)
                value = values[0]
                while value in values:
                    value = (values[0] & agree) | (self.integer(0, 0xFFFF) & ~agree & 0xFFFF)
            elif ps and cand.wake and (wake_first and not sends or self.chance(0.5)):
                value = cfg.rntis[ps[0]].value
            elif entries and self.chance(0.75):
                value = cfg.rntis[self.choice(entries)].value
            else:
                # An RNTI the candidate does not check, configured, disabled or not at all
                others = [r.value for n, r in enumerate(cfg.rntis)
                          if r.value and not cand.rnti_mask >> n & 1]
                value = self.integer(1, 0xFFFF)
                if others and self.chance(0.5):
                    value = self.choice(others)
                while any(value == cfg.rntis[r].value for r in entries):
                    value = self.integer(1, 0xFFFF)
            size = cfg.size_classes[cand.size_class].payload_size
            sends.append((cand.raw_idx, self.sc.payload(size), value))
        return sends

    def cost(self, occasion):
        cycles = 0
        for cand in occasion.decodes():
            A = self.cfg.size_classes[cand.size_class].payload_size
            _, N, _ = polar.code_params(A, 108 * cand.level)
            cycles += decode_cycles(N, self.cfg.list_size)
        return cycles

    def occasion(self, cmd=None, noise_only=False, image=True):
        """Push one command with its LLR image; returns the command."""
        sc = self.sc
        cmd = cmd or (self.command_error() if self.chance(0.06) else self.command())
        occasion = candidates.generate(self.cfg, cmd)
        self.events["occasions"] += 1
        if occasion.status != "OK":
            self.events["command_errors"] += 1
            sc.say(f"occasion {cmd.tag:#04x}: command error {occasion.error}")
            sc.push(cmd)
            self.entries += 1
            self.cycles += 300
            return cmd
        sends = [] if noise_only or self.chance(0.15) else self.sends(cmd, occasion)
        sigma = self.choice(SIGMAS)
        kinds = {}
        for cand in occasion.candidates:
            kinds[cand.kind] = kinds.get(cand.kind, 0) + 1
        wake = (f", window {cmd.window_tag:#04x}{' last' if cmd.window_last else ''}"
                if cmd.wake_occasion else "")
        if cmd.cell_mask != 1:
            self.events["cross_carrier_commands"] += 1
        sc.say(f"occasion {cmd.tag:#04x}: CORESET {cmd.coreset}, slot {cmd.slot}, mask "
               f"{cmd.search_space_mask:#05x}, cells {cmd.cell_mask:#03x}, base {cmd.llr_base}, "
               f"{occasion.raw_count} raw {kinds}, {len(sends)} sent, sigma {sigma}{wake}")
        sc.push(cmd, sc.image(self.cfg, cmd, sends, sigma) if image else None)
        self.entries += 1
        self.cycles += self.cost(occasion) + 400
        return cmd

    # Episodes
    def checkpoint(self):
        """Wait for every output, then check the registers that follow progress."""
        sc = self.sc
        sc.sync()
        sc.poll(STATUS, 0, 1)
        self.entries = 0
        sc.write(INT_STATUS, INT_RING_FULL | INT_AXI_ERROR, err=0)
        sc.read(INT_STATUS)
        sc.irq()
        sc.read(STATUS)
        sc.read(QUEUE_STATUS)
        if self.pointer_known:
            sc.read(RING_WR_PTR)
        sc.read(LLR_RELEASE, mask=0xFFFF if self.counts_known else 0xFF)
        if self.counts_known:
            sc.read(CNT_OCCASIONS)
        if self.trials_known:
            sc.read(CNT_TRIALS)
        sc.read(CNT_HITS)
        sc.read(CNT_DECISIONS)
        if self.chance(0.5):
            sc.write(INT_STATUS, self.integer(0, 0x7F), err=0)
            sc.write(INT_ENABLE, self.integer(0, 0x7F) & INT_PREDICTED, err=0)
            sc.read(INT_STATUS)
            sc.irq()
        if self.chance(0.25):
            self.ring(self.choice([0, 1, 2, 3, 4, 5, 6, 7, 11, 15]))
        if self.chance(0.25):
            self.clock()

    def clock(self):
        """Decoder clock gate forced on, or a hold-off of 0 to 255 cycles."""
        value = int(self.chance(0.2)) | self.integer(0, 255) << 8
        self.sc.write(CLK_CTRL, value, err=0)
        self.sc.read(CLK_CTRL)

    def ring(self, size):
        """A ring of 2^size slots anywhere in the 32-bit address space."""
        sc = self.sc
        self.pointer_known = True
        sc.write(RING_BASE, self.ring_base(size), err=0)
        sc.write(RING_SIZE, size, err=0)

    def ring_base(self, size):
        # Leave room for the two-slot ring of the flush episode, so no slot wraps past 2^32
        return self.integer(0, (1 << 26) - (1 << max(size, 1))) << 6

    def room(self):
        if self.entries >= QUEUE_ENTRIES:
            self.checkpoint()

    def abort(self):
        """Abort a noise-only command at a random point of its run."""
        sc = self.sc
        self.checkpoint()
        if self.chance(0.5):
            self.occasion()
        for _ in range(10):
            cmd = self.command(wake_ok=False)
            if candidates.generate(self.cfg, cmd).status == "OK":
                break
        else:
            return
        cmd = self.occasion(cmd, noise_only=True)
        sc.wait(self.integer(0, 6000))
        try:
            sc.abort_any(cmd.tag)
        except AssertionError as error:
            sc.say(f"abort of {cmd.tag:#04x} left out: {error}")
            return
        sc.say(f"abort of {cmd.tag:#04x}")
        self.events["aborts"] += 1
        self.trials_known = False

    def flush(self):
        """Stall the block behind a full ring, queue commands and a commit, then flush."""
        sc = self.sc
        self.checkpoint()
        sc.say("flush with the block stalled")
        sc.write(RING_SIZE, 1, err=0)
        sc.ring(False)
        self.pointer_known = False
        sc.fill(Command(tag=self.next_tag(), slot=0, coreset=3, search_space_mask=0), level=2,
                limit=24)
        before = self.integer(0, 3)
        commit = int(self.chance(0.4))
        after = self.integer(0 if before or commit else 1, min(2, 5 - before - commit))
        for _ in range(before):
            self.occasion(image=False)
        if commit:
            self.commit(wait=False)
        for _ in range(after):
            self.occasion(image=False)
        sc.read(QUEUE_STATUS, 2 + before + after + commit, progress=True)
        sc.flush(in_queue=2 + before + after)
        self.events["flushes"] += 1
        self.events["flushed"] += before + after
        sc.ring(True)
        self.counts_known = False
        self.occasion()
        self.checkpoint()
        self.ring(self.integer(2, 7))

    def axi_error(self):
        """An error response on one of the next bursts, then the clear."""
        sc = self.sc
        self.checkpoint()
        offset = self.integer(0, 2)
        response = self.choice([AXI_SLVERR, AXI_DECERR])
        ring_index = sc.model.block.ring_records + offset
        sc.say(f"{'SLVERR' if response == AXI_SLVERR else 'DECERR'} on the burst of ring "
               f"slot {ring_index}")
        sc.axi(self.integer(0, 30), self.integer(0, 30), self.integer(0, 40), self.integer(1, 4))
        sc.axi_error(offset, response)

        # Give only the first command an image, because the halted writer holds back releases
        self.occasion()
        sc.drain()
        while sc.model.block.ring_records <= ring_index:
            self.occasion(self.command_error())
            sc.drain()
        sc.poll(AXI_ERROR, 1 | (ring_index & 0xFFFF) << 16, cycles=200000)
        sc.read(INT_STATUS, INT_AXI_ERROR, mask=INT_AXI_ERROR, progress=True)
        sc.read(RING_WR_PTR, ring_index & 0xFFFF, progress=True)
        sc.wait(self.integer(0, 2000))
        sc.write(INT_STATUS, INT_AXI_ERROR, err=0)
        sc.write(CTRL, CTRL_AXI_ERROR_CLEAR, err=0)
        self.events["axi_errors"] += 1
        self.checkpoint()
        sc.read(AXI_ERROR, 0, mask=1, progress=True)

    def stalls(self):
        if self.chance(0.3):
            self.sc.axi()
        else:
            self.sc.axi(self.integer(0, 70), self.integer(0, 70), self.integer(0, 60),
                        self.integer(1, 4))

    def power(self):
        sc = self.sc
        if self.chance(0.2):
            sc.power(2)
        else:
            sc.power(0, self.integer(5, 100))

    def power_hold(self):
        """The power controller holds ready low for a while."""
        sc = self.sc
        sc.power(1)
        sc.wait(self.integer(500, 8000))
        sc.power(0, self.integer(10, 90))
        self.events["power_holds"] += 1

    def ring_pause(self):
        self.sc.ring_pause(self.integer(2000, 20000))
        self.events["ring_pauses"] += 1

    def absent_abort(self):
        self.sc.say("abort of a tag that is not in the block")
        self.sc.abort((self.tag + 128) & 0xFF, completed=None)

    def new_config(self):
        self.room()
        self.commit()

    def run(self):
        sc = self.sc
        sc.watchdog(400000)
        size = self.integer(2, 7)
        sc.start(ring_base=self.ring_base(size), ring_size=size,
                 int_enable=self.integer(0, 0x7F))
        self.stalls()
        self.power()
        self.clock()
        self.commit(self.config())

        # Every seed has each episode once at a random point, and more at random
        episodes = [self.new_config, self.abort, self.flush, self.axi_error, self.power_hold,
                    self.ring_pause]
        order = [episodes[int(i)] for i in self.rng.permutation(len(episodes))]
        marks = sorted(self.rng.uniform(0.05, 0.9, len(order)) * CYCLE_BUDGET)
        weights = ((self.new_config, 0.04), (self.abort, 0.03), (self.flush, 0.02),
                   (self.axi_error, 0.02), (self.stalls, 0.05), (self.power, 0.04),
                   (self.power_hold, 0.01), (self.ring_pause, 0.02), (self.absent_abort, 0.01),
                   (self.checkpoint, 0.08))
        while self.cycles < CYCLE_BUDGET:
            if order and self.cycles >= marks[0]:
                marks.pop(0)
                order.pop(0)()
                continue
            pick = self.rng.random()
            for action, weight in weights:
                if pick < weight:
                    action()
                    break
                pick -= weight
            else:
                self.room()
                self.occasion()
        for action in order:
            action()
        self.checkpoint()


def tally(sc):
    """Dispositions of every expected summary record."""
    counts = dict.fromkeys(DISPOSITIONS, 0)
    for segment in sc.segments:
        for words, *_ in segment.records:
            if words[0] & 0xFF != 2:
                continue
            for i in range((words[0] >> 40) & 0x7F):
                code = (words[2 + i // 16] >> (4 * (i % 16))) & 0xF
                if 1 <= code <= len(DISPOSITIONS):
                    counts[DISPOSITIONS[code - 1]] += 1
    return counts


def build(seed=1):
    sc = Scenario(f"randomized seed {seed}", seed=seed, cores=False)
    draw = Draw(sc, seed)
    sc.say(f"random draws from seed {seed}")
    draw.run()
    sc.drain()
    counts = tally(sc)
    text = ", ".join(f"{count} {name}" for name, count in counts.items())
    events = ", ".join(f"{count} {name.replace('_', ' ')}" for name, count in draw.events.items())
    sc.say(f"seed {seed} dispositions: {text}")
    sc.say(f"seed {seed} events: {events}")
    print(f"seed {seed} dispositions: {text}")
    print(f"seed {seed} events: {events}, about {int(draw.cycles)} decode cycles")
    return sc
