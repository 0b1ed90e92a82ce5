# Two list paths that pass the CRC for two configured RNTIs

import numpy as np

from plw_vectors import (REC_DCI, Command, Config, CoresetCfg, RntiCfg, Scenario,
                         SearchSpaceCfg, candidates, fetch, polar, scramble)
from plw_model import decoder

C_RNTI = 0x3C5A
LOW_ENTRY = 2
HIGH_ENTRY = 5
LOW_RNTI = 0x6D21
HIGH_RNTI = LOW_RNTI ^ 1 << 11
PAYLOAD_SIZE = 12
LLR_SCALE = 16


def two_path_config(list_size):
    """One common set of four AL1 candidates whose RNTI set holds the C-RNTI and a pair of
    RNTIs that differ in one bit, the pair in entries 2 and 5."""
    cfg = Config(numerology=1, list_size=list_size, cell_id=77, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1,
                                          rnti_mask=0b100101, num_candidates=[4, 0, 0, 0, 0])
    cfg.size_classes[0].payload_size = PAYLOAD_SIZE
    cfg.size_classes[0].rnti_mask = 0b100101
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[LOW_ENTRY] = RntiCfg(enable=True, value=LOW_RNTI)
    cfg.rntis[HIGH_ENTRY] = RntiCfg(enable=True, value=HIGH_RNTI)
    return cfg


def candidate_rntis(cfg, cand):
    return [(r, cfg.rntis[r].value) for r in range(len(cfg.rntis)) if cand.rnti_mask >> r & 1]


def mixed_soft_bits(rng, cfg, cand, first_entry):
    """Received soft bits of one payload sent under both RNTIs of the pair: the codeword of
    first_entry's RNTI over a mild channel, with small random values where the two codewords
    differ. Draw again until both paths pass and list index 0 passes for first_entry."""
    A = PAYLOAD_SIZE
    E = candidates.E_PER_CCE * cand.level
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    first = cfg.rntis[first_entry].value
    second = first ^ LOW_RNTI ^ HIGH_RNTI
    for attempt in range(400):
        payload = rng.integers(0, 2, A)
        code_first = polar.encode(polar.crc_attach(payload, first), K, N, E)
        code_second = polar.encode(polar.crc_attach(payload, second), K, N, E)
        received = 1.0 - 2.0 * code_first + 0.3 * rng.standard_normal(E)
        soft = np.clip(np.rint(received * LLR_SCALE), -127, 127).astype(int)
        differ = code_first != code_second
        soft[differ] = rng.integers(-2, 3, int(differ.sum()))
        outcome = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, cfg.list_size,
                                 candidate_rntis(cfg, cand))
        entries = {entry for _, entry in outcome.passing}
        if entries == {LOW_ENTRY, HIGH_ENTRY} and outcome.passing[0][1] == first_entry:
            print(f"  candidate {cand.raw_idx}: attempt {attempt}, passing (path, entry) "
                  f"{outcome.passing}")
            return soft
    raise RuntimeError(f"no mixed codeword with entry {first_entry} at list index 0")


def occasion(sc, cfg, tag, slot, placements):
    """Push one command whose candidates carry mixed codewords, given as raw index and the
    RNTI entry that list index 0 must pass for, with noise on the other candidates."""
    cmd = Command(tag=tag, slot=slot, coreset=0, search_space_mask=0b1, llr_base=0)
    occ = candidates.generate(cfg, cmd)
    image = sc.image(cfg, cmd)
    base, rows = sc.images[image]
    buffer = fetch.new_buffer()
    indices = (base + np.arange(len(rows))) % fetch.BUFFER_BEATS
    buffer[indices] = rows
    for raw_idx, first_entry in placements:
        cand = occ.candidates[raw_idx]
        soft = mixed_soft_bits(sc.rng, cfg, cand, first_entry)
        c_init = occ.c_init_ue if cand.ue_scrambling else occ.c_init_common
        sent = scramble.descramble(soft, c_init).astype(np.int8)
        fetch.write_candidate(buffer, cfg, cmd, cand.first_cce, cand.al_log2, sent)
    sc.images[image] = (base, buffer[indices])
    sc.push(cmd, image)
    return placements


def check_winners(sc, cfg, tag, placements):
    """The model's outcome of each mixed candidate must have both RNTIs of the pair passing,
    and its one DCI record must carry list index 0's entry."""
    trials = {t.raw_idx: t.outcome for t in sc.model.block.trials if t.tag == tag}
    records = [r.words for r in sc.model.block.records if r.tag == tag]
    dci = {words[0] >> 16 & 0x7F: words for words in records if words[0] & 0xFF == REC_DCI}
    for raw_idx, first_entry in placements:
        outcome = trials[raw_idx]
        words = dci.get(raw_idx)
        if words is None or {entry for _, entry in outcome.passing} != {LOW_ENTRY, HIGH_ENTRY}:
            raise AssertionError(f"tag {tag:#x} candidate {raw_idx}: passing {outcome.passing}, "
                                 f"record {words}")
        entry = words[0] >> 56 & 7
        value = words[1] & 0xFFFF
        metric = words[1] >> 16 & 0xFFF
        text = (f"tag {tag:#04x} candidate {raw_idx}: passing (path, entry) {outcome.passing}, "
                f"record entry {entry} RNTI {value:#06x} metric {metric}")
        print(text)
        if (entry, value) != (first_entry, cfg.rntis[first_entry].value) \
                or outcome.path != outcome.passing[0][0]:
            raise AssertionError(f"{text}: not list index 0 with entry {first_entry}")
    if len(dci) != len(placements):
        raise AssertionError(f"tag {tag:#x}: {len(dci)} DCI records for {len(placements)} hits")


def build():
    sc = Scenario("two_paths", seed=2)
    sc.watchdog(200000)
    sc.start()
    previous = None
    for list_size, tag in ((2, 0x30), (8, 0x40)):
        cfg = two_path_config(list_size)
        sc.say(f"list size {list_size}: RNTIs {LOW_RNTI:#06x} in entry {LOW_ENTRY} and "
               f"{HIGH_RNTI:#06x} in entry {HIGH_ENTRY} both pass")
        print(f"list size {list_size}")
        sc.configure(cfg, previous=previous)
        sc.wait_commit()
        # List index 0 passes for the lower entry on one candidate and the higher on another
        placements = occasion(sc, cfg, tag, 3, [(0, LOW_ENTRY), (2, HIGH_ENTRY)])
        sc.sync()
        check_winners(sc, cfg, tag, placements)
        placements = occasion(sc, cfg, tag + 1, 4, [(1, HIGH_ENTRY), (3, LOW_ENTRY)])
        sc.sync()
        check_winners(sc, cfg, tag + 1, placements)
        previous = cfg
    return sc
