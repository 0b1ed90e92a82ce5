# Shortened AL1 candidates decoded over AWGN

import numpy as np

from plw_vectors import (Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg,
                         candidates, find, polar, scramble)

from plw_model import decoder, stimulus

C_RNTI = 0x3A5D
PAYLOAD = 40
CANDIDATES = 4
SENT = (0, 2)
OCCASIONS = 2

# Scale soft bits by 16 rather than the usual 96, so that the +127 fill of a shortened
# position outweighs any received bit and a wrong fill changes some outcomes at this noise
LLR_SCALE = 16.0
SIGMA = 0.8
NOISE_SEED = 7
SEARCH_LIMIT = 600


def config():
    cfg = Config(numerology=0, list_size=8, cell_id=301, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1,
                                          rnti_mask=0b1,
                                          num_candidates=[CANDIDATES, 0, 0, 0, 0])
    cfg.size_classes[0].payload_size = PAYLOAD
    cfg.size_classes[0].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def visible(outcome):
    """What the records show of one outcome."""
    if outcome.result != "HIT":
        return (outcome.result,)
    return (outcome.result, outcome.rnti_idx, outcome.metric, tuple(int(b) for b in outcome.bits))


def sensitive(cfg, cmd, cand):
    """Soft bits of the first noise draw whose decode changes when buffer position E holds 0."""
    occasion = candidates.generate(cfg, cmd)
    c_init = occasion.c_init_ue if cand.ue_scrambling else occasion.c_init_common
    E = candidates.E_PER_CCE << cand.al_log2
    K, N, mode = polar.code_params(PAYLOAD, E)
    if mode != "shortening":
        raise ValueError(f"candidate {cand.raw_idx} is {mode}, not shortened")
    frozen = polar.frozen_mask(K, N, E)
    zeroed = polar.subblock_pattern(N)[E]
    for draw in range(SEARCH_LIMIT):
        rng = np.random.default_rng((NOISE_SEED, cmd.tag, cand.raw_idx, draw))
        payload = rng.integers(0, 2, PAYLOAD)
        llrs = stimulus.candidate_soft_bits(cfg, occasion, cand, payload, C_RNTI,
                                            amplitude=LLR_SCALE, noise=SIGMA * LLR_SCALE, rng=rng)

        # Decode as the model does, then again with the first shortened position zeroed
        soft = scramble.descramble(llrs, c_init)
        llr = polar.rate_recover(soft, K, N, E)
        good = decoder.decode(llr, frozen, K, PAYLOAD, cfg.list_size, [(0, C_RNTI)])
        llr[zeroed] = 0
        bad = decoder.decode(llr, frozen, K, PAYLOAD, cfg.list_size, [(0, C_RNTI)])
        if visible(good) != visible(bad):
            print(f"occasion {cmd.tag}, candidate {cand.raw_idx}: draw {draw} gives "
                  f"{good.result}, {bad.result} with the fill zeroed")
            return llrs, visible(good)
    raise RuntimeError(f"occasion {cmd.tag}, candidate {cand.raw_idx}: no draw in "
                       f"{SEARCH_LIMIT} depends on the shortening fill")


def build():
    sc = Scenario("shortened_noisy", seed=108)
    cfg = config()
    sc.start_committed(cfg, watchdog=400000)

    sc.say(f"A = {PAYLOAD} at AL1, sigma {SIGMA} at LLR scale {LLR_SCALE:g}, soft bits "
           f"chosen so that each decode depends on the shortening fill")
    chosen = {}
    for tag in range(OCCASIONS):
        cmd = Command(tag=tag, slot=tag, coreset=0, search_space_mask=0b1, llr_base=64 * tag)
        occasion = candidates.generate(cfg, cmd)
        sends = []
        for m in SENT:
            cand = occasion.candidates[find(occasion, ss=0, al=1, m=m, cls=0)]
            llrs, chosen[(tag, cand.raw_idx)] = sensitive(cfg, cmd, cand)
            sends.append((cand, llrs))
        sc.push(cmd, sc.image(cfg, cmd, sigma=SIGMA, scale=LLR_SCALE, soft=sends))
    sc.sync()

    # Check that the block model reads the chosen soft bits as the search did
    for trial in sc.model.block.trials:
        key = (trial.tag, trial.raw_idx)
        if key in chosen and visible(trial.outcome) != chosen.pop(key):
            raise AssertionError(f"model decodes candidate {key} otherwise than the search")
    if chosen:
        raise AssertionError(f"model made no trial of candidates {sorted(chosen)}")
    return sc

