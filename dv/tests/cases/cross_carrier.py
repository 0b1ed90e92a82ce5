# Candidate selection by scheduled cell, shared by the cross-carrier cases

import numpy as np

from plw_vectors import LLR_SCALE, NOISE_SIGMA, candidates, polar, scramble


def decodes(occasion, cell=None, ss=None, al=None, m=None, cls=None):
    """Decodes of an occasion that match every given item; al is the aggregation level."""
    return [cand for cand in occasion.candidates
            if cand.kind == candidates.NORMAL and (cell is None or cand.cell == cell)
            and (ss is None or cand.ss_idx == ss) and (al is None or cand.level == al)
            and (m is None or cand.m == m) and (cls is None or cand.size_class == cls)]


def span(cand):
    return set(range(cand.first_cce, cand.first_cce + cand.level))


def pick(sc, cfg, cmd, wanted, used=None):
    """Sends (raw index, payload, RNTI value) for (RNTI, where) pairs on matching decodes whose
    CCEs do not meet, nor meet used. The first such assignment in candidate order is taken,
    and used gains its CCEs."""
    occasion = candidates.generate(cfg, cmd)
    used = set() if used is None else used
    options = [decodes(occasion, **where) for _, where in wanted]

    # Search depth first, so that an early pair never takes the only place of a later one
    def place(index, taken):
        if index == len(options):
            return []
        for cand in options[index]:
            if not span(cand) & taken:
                rest = place(index + 1, taken | span(cand))
                if rest is not None:
                    return [cand] + rest
        return None

    chosen = place(0, set(used))
    if chosen is None:
        raise ValueError(f"no free decodes for {[where for _, where in wanted]} in occasion "
                         f"{cmd.tag:#x}")
    sends = []
    for cand, (rnti, _) in zip(chosen, wanted):
        used |= span(cand)
        size = cfg.size_classes[cand.size_class].payload_size
        sends.append((cand.raw_idx, sc.payload(size), rnti))
    return sends


def describe(sc, cfg, cmd):
    """Progress line with the candidate counts of a command."""
    occasion = candidates.generate(cfg, cmd)
    if occasion.status != candidates.STATUS_OK:
        sc.say(f"occasion {cmd.tag:#04x}: command error {occasion.error}")
        return occasion
    cells = sorted({cand.cell for cand in occasion.candidates})
    sc.say(f"occasion {cmd.tag:#04x}: cells {cells}, {occasion.raw_count} candidates, "
           f"{len(occasion.decodes())} decodes")
    return occasion


def soft_bits(sc, cfg, cmd, raw_idx, payload, rnti):
    """(candidate, soft bits) of one transmission on a decode of cmd, made as Scenario.image()
    makes them, for an image that another command of the same LLR region reads too."""
    occasion = candidates.generate(cfg, cmd)
    cand = occasion.candidates[raw_idx]
    size = cfg.size_classes[cand.size_class].payload_size
    E = candidates.E_PER_CCE << cand.al_log2
    K, N, _ = polar.code_params(size, E)
    bits = polar.encode(polar.crc_attach(payload, rnti), K, N, E)
    c_init = occasion.c_init_ue if cand.ue_scrambling else occasion.c_init_common
    symbols = 1.0 - 2.0 * scramble.scramble_bits(bits, c_init)
    received = symbols + sc.rng.normal(0.0, NOISE_SIGMA, E)
    return cand, np.clip(np.rint(received * LLR_SCALE), -128, 127).astype(np.int8)


def placed(sc, cfg, command, wanted, slots):
    """(command, sends) for the first slot of slots in which pick() places every send; command
    makes the command of a slot."""
    for slot in slots:
        cmd = command(slot)
        try:
            return cmd, pick(sc, cfg, cmd, wanted)
        except ValueError:
            continue
    raise ValueError(f"no slot places {[where for _, where in wanted]} apart")
