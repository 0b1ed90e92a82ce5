# Scrambling kind in the duplicate key, across common sets, UE-specific sets and cells

from plw_vectors import (CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates)
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe, span

C_RNTI = 0x51A7
SI_RNTI = 0xFFFF
SIZE = 40

# CORESET 0 has a scrambling ID of its own, so its UE-specific sets scramble with the C-RNTI
# and its common sets do not. CORESET 1 has none, so every set on it scrambles alike.
OWN_ID = 0
CELL_ID_ONLY = 1

# Sets: a common and a UE-specific set on each CORESET, the common one first. Classes 0
# (common), 1 (cell 0) and 5 (cell 1) have one payload size.
SETS = {OWN_ID: (0, 1), CELL_ID_ONLY: (2, 3)}
COUNTS = [0, 0, 0, 2, 1]


def config():
    cfg = Config(numerology=0, list_size=4, cell_id=310, c_rnti=C_RNTI)
    cfg.cells[1] = CellCfg(configured=True, n_ci=2)
    cfg.coresets[OWN_ID] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6,
                                      scrambling_id_valid=True, scrambling_id=500)
    cfg.coresets[CELL_ID_ONLY] = CoresetCfg(enable=True, num_groups=16, duration=1,
                                            bundle_size=6)
    for coreset, (common, ue) in SETS.items():
        cfg.search_spaces[common] = SearchSpaceCfg(enable=True, coreset=coreset, common=True,
                                                   class_mask=1 << 0, rnti_mask=0b10,
                                                   num_candidates=COUNTS)
        ss = SearchSpaceCfg(enable=True, coreset=coreset, common=False, class_mask=1 << 1,
                            rnti_mask=0b01, num_candidates=COUNTS)
        ss.cells[1] = SsCellCfg(configured=True, class_mask=1 << 5, num_candidates=COUNTS)
        cfg.search_spaces[ue] = ss
    for size_class, rntis in ((0, 0b10), (1, 0b01), (5, 0b01)):
        cfg.size_classes[size_class].payload_size = SIZE
        cfg.size_classes[size_class].rnti_mask = rntis
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


def checked(sc, cfg, cmd):
    """The occasion, checked against the duplicate rule: a UE-specific candidate merges into a
    common one on the same CCEs only where both scramble alike, and the candidate of cell 1
    always merges into the one of cell 0 of its set."""
    occasion = describe(sc, cfg, cmd)
    alike = not cfg.coresets[cmd.coreset].scrambling_id_valid
    common, ue = SETS[cmd.coreset]
    for cand in occasion.candidates:
        if cand.ss_idx != ue:
            continue
        owner = occasion.candidates[cand.dup_of] if cand.dup_of is not None else None
        shared = [c for c in occasion.candidates if c.ss_idx == common
                  and (c.first_cce, c.level) == (cand.first_cce, cand.level)]
        if alike and shared:
            good = owner is not None and owner.ss_idx == common
        elif cand.cell == 1:
            good = owner is not None and owner.ss_idx == ue and owner.cell == 0
        else:
            good = cand.kind == candidates.NORMAL
        if not good:
            raise AssertionError(f"occasion {cmd.tag:#x}: candidate {cand.raw_idx} is "
                                 f"{cand.kind} of {owner}")
    return occasion


def send(sc, cfg, cand, rnti):
    return cand.raw_idx, sc.payload(cfg.size_classes[cand.size_class].payload_size), rnti


def build():
    sc = Scenario("cell_scrambling", seed=2727)
    cfg = config()
    sc.start_committed(cfg)

    for number, coreset in enumerate((OWN_ID, CELL_ID_ONLY, OWN_ID, CELL_ID_ONLY)):
        common, ue = SETS[coreset]
        kind = "a scrambling ID" if coreset == OWN_ID else "the cell ID"
        sc.say(f"common and UE-specific sets of two cells on one CCE set, CORESET {coreset} "
               f"with {kind}")
        cmd = Command(tag=0x70 + number, slot=3 + 2 * number, coreset=coreset,
                      search_space_mask=1 << common | 1 << ue, cell_mask=0b0011,
                      llr_base=200 * number)
        occasion = checked(sc, cfg, cmd)
        if number < 2:
            # A C-RNTI DCI on the AL16 CCEs, which a common decode also covers
            target = decodes(occasion, ss=ue, al=16, cell=0)
            if not target:
                target = [occasion.candidates[c.dup_of]
                          for c in occasion.candidates if c.ss_idx == ue and c.level == 16]
            sends = [send(sc, cfg, target[0], C_RNTI)]
        else:
            # An SI DCI on the common AL8 candidate at CCE 0 and a C-RNTI DCI at CCE 8
            first = decodes(occasion, ss=common, al=8, m=0)[0]
            second = next(c for c in occasion.candidates if c.ss_idx == ue and c.level == 8
                          and c.cell == 0 and not span(c) & span(first))
            if second.dup_of is not None:
                second = occasion.candidates[second.dup_of]
            sends = [send(sc, cfg, first, SI_RNTI), send(sc, cfg, second, C_RNTI)]
        sc.say(f"occasion {cmd.tag:#04x}: sends on raw candidates {[s[0] for s in sends]}")
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
