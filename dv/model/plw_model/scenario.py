"""Random configurations and commands that pass the block's checks."""

import numpy as np

from .config import (CellCfg, ClassCfg, Command, Config, CoresetCfg, FieldCfg, RntiCfg, SearchSpaceCfg, SsCellCfg,
                     WakeCfg)

CROSS_CLASSES = 8


def random_coreset(rng, max_groups=45):
    duration = int(rng.integers(1, 4))
    groups = int(rng.integers(1, max_groups + 1))
    if rng.random() < 0.5:
        return CoresetCfg(enable=True, num_groups=groups, duration=duration, bundle_size=6)
    bundles = [2, 6] if duration < 3 else [3, 6]
    options = [(b, r) for b in bundles for r in (2, 3, 6) if (6 * groups * duration) % (b * r) == 0]
    bundle, size = options[int(rng.integers(len(options)))]
    return CoresetCfg(enable=True, num_groups=groups, duration=duration, interleaved=True, bundle_size=bundle,
                      interleaver_size=size, shift_index=int(rng.integers(0, 275)),
                      scrambling_id_valid=bool(rng.random() < 0.5), scrambling_id=int(rng.integers(0, 1 << 16)))


def random_config(rng, wake=False, max_candidates=3, cells=False):
    """A configuration that passes every commit check.

    Every search space set has at most max_candidates candidates per level.
    With wake set, set 0 is a wake-up set on class 0 with a PS-RNTI entry.
    With cells set, the cell table, cross-carrier entries of the UE-specific
    sets, more classes with payload sizes that repeat, carrier indicators and
    the core count are drawn too.
    """
    cfg = Config(numerology=int(rng.integers(0, 4)), list_size=int(rng.choice([1, 2, 4, 8])),
                 cell_id=int(rng.integers(0, 1024)), c_rnti=int(rng.integers(1, 1 << 16)))
    for p in range(3):
        if p == 0 or rng.random() < 0.5:
            cfg.coresets[p] = random_coreset(rng)
    enabled = [p for p in range(3) if cfg.coresets[p].enable]

    rnti_count = int(rng.integers(1, 5))
    values = rng.choice(1 << 16, size=rnti_count, replace=False)
    for r in range(rnti_count):
        cfg.rntis[r] = RntiCfg(True, False, int(values[r]))
    if wake:
        cfg.rntis[0].ps_rnti = True
        cfg.wake = WakeCfg(enable=True, budget=int(rng.integers(0, 3)), default_wake=bool(rng.random() < 0.5))
    all_rntis = (1 << rnti_count) - 1

    for c in range(4):
        size = int(rng.integers(12, 141))
        fields = []
        for _ in range(4):
            width = int(rng.integers(0, min(32, size) + 1))
            fields.append(FieldCfg(int(rng.integers(0, size - width + 1)), width))
        dormancy = int(rng.integers(0, 6))
        cfg.size_classes[c] = ClassCfg(payload_size=size, rnti_mask=all_rntis, fields=fields,
                                       wake_position=int(rng.integers(0, size - dormancy)),
                                       dormancy_bits=dormancy)

    for s in range(int(rng.integers(1, 6))):
        counts = [int(rng.integers(0, max_candidates + 1)) for _ in range(5)]
        if not any(counts):
            counts[2] = 1
        cfg.search_spaces[s] = SearchSpaceCfg(
            enable=True, coreset=int(rng.choice(enabled)), common=bool(rng.random() < 0.4), wake_up=False,
            class_mask=int(rng.integers(1, 4)), rnti_mask=int(rng.integers(1, all_rntis + 1)),
            num_candidates=counts)
    if wake:
        cfg.search_spaces[0].wake_up = True
        cfg.search_spaces[0].class_mask = 1
        cfg.search_spaces[0].rnti_mask |= 1
    if cells:
        _cross_carrier(rng, cfg, max_candidates)
    return cfg


def _cross_carrier(rng, cfg, max_candidates):
    cfg.cores = int(rng.integers(1, 3))

    # Classes 4 and up repeat the payload sizes of the first four
    for k in range(4, CROSS_CLASSES):
        cfg.size_classes[k] = ClassCfg(payload_size=cfg.size_classes[int(rng.integers(0, 4))].payload_size,
                                       rnti_mask=cfg.size_classes[0].rnti_mask)
    for cls in cfg.size_classes[:CROSS_CLASSES]:
        if rng.random() < 0.5:
            cls.cif_valid = True
            cls.cif_position = int(rng.integers(0, cls.payload_size - 2))

    values = rng.choice(7, size=3, replace=False) + 1
    for c in range(1, 4):
        if rng.random() < 0.7:
            cfg.cells[c] = CellCfg(configured=True, n_ci=int(values[c - 1]))
    for ss in cfg.search_spaces:
        if not ss.enable or ss.common:
            continue
        for c in range(1, 4):
            if cfg.cells[c].configured and rng.random() < 0.6:
                counts = [int(rng.integers(0, max_candidates + 1)) for _ in range(5)]
                ss.cells[c] = SsCellCfg(configured=True, class_mask=int(rng.integers(1, 1 << CROSS_CLASSES)),
                                        num_candidates=counts)


def random_command(rng, cfg, tag, wake_occasion=False, window_tag=0, window_last=False, cells=False):
    """A command on an enabled CORESET with the sets of that CORESET, at a legal slot and base.

    With cells set, the cell mask is a random non-empty set of configured cells.
    """
    enabled = [p for p in range(3) if cfg.coresets[p].enable]
    coreset = int(rng.choice(enabled))
    sets = [s for s, ss in enumerate(cfg.search_spaces) if ss.enable and ss.coreset == coreset]
    mask = 0
    for s in sets:
        if rng.random() < 0.7:
            mask |= 1 << s
    if not mask and sets:
        mask = 1 << sets[0]
    cs = cfg.coresets[coreset]
    room = 1024 - cs.duration * cs.row_stride
    cmd = Command(tag=tag & 0xFF, slot=int(rng.integers(0, 10 << cfg.numerology)), coreset=coreset,
                  search_space_mask=mask, llr_base=int(rng.integers(0, room + 1)),
                  wake_occasion=wake_occasion, window_tag=window_tag, window_last=window_last)
    if cells:
        configured = [c for c in range(4) if cfg.configured_cell_mask() >> c & 1]
        cmd.cell_mask = 0
        while not cmd.cell_mask:
            cmd.cell_mask = sum(1 << c for c in configured if rng.random() < 0.6)
    return cmd


def random_payload(rng, cfg, cand):
    return np.asarray(rng.integers(0, 2, cfg.size_classes[cand.size_class].payload_size), dtype=int)
