"""Decoder statistics on AWGN and on noise-only candidates.

Plain functions for measurement runs outside CI: block error rate of the
fixed-point decoder and of the floating-point list decoder at the same L,
false detections on noise, and Clopper-Pearson bounds. BPSK symbols of
amplitude 1 carry the code bits; the fixed-point decoder gets
round(scale x received / sigma) clipped to -127..127, so the noise standard
deviation is scale LLR units whatever the SNR. A min-sum decoder sees this
as a scaled LLR. An absolute scale saturates the decoder's 8-bit internal
values on low-rate codes, where many channel values are combined.
"""

from dataclasses import dataclass

import numpy as np
from scipy.stats import beta

from . import decoder, polar, reference

DEFAULT_SCALE = 4.0
SHORTENED_LLR = 1e9


@dataclass
class Count:
    errors: int
    trials: int

    @property
    def rate(self):
        return self.errors / self.trials if self.trials else float("nan")

    def bounds(self, confidence=0.95):
        return clopper_pearson(self.errors, self.trials, confidence)


def clopper_pearson(errors, trials, confidence=0.95):
    """Two-sided Clopper-Pearson interval of a binomial proportion."""
    alpha = 1.0 - confidence
    low = 0.0 if errors == 0 else float(beta.ppf(alpha / 2, errors, trials - errors + 1))
    high = 1.0 if errors == trials else float(beta.ppf(1 - alpha / 2, errors + 1, trials - errors))
    return low, high


def noise_sigma(ebn0_db, A, E):
    """Noise standard deviation per real dimension for BPSK at Eb/N0 with rate A / E."""
    ebn0 = 10.0 ** (ebn0_db / 10.0)
    return float(np.sqrt(1.0 / (2.0 * ebn0 * A / E)))


def rate_recover_float(e_llrs, K, N, E):
    """Floating-point rate recovery without clipping."""
    e = np.asarray(e_llrs, dtype=float)
    _, _, mode = polar.code_params(K - polar.CRC_LENGTH, E)
    buffer = np.zeros(N)
    if mode == "repetition":
        np.add.at(buffer, np.arange(E) % N, e)
    elif mode == "puncturing":
        buffer[N - E:] = e
    else:
        buffer[:E] = e
        buffer[E:] = SHORTENED_LLR
    llr = np.zeros(N)
    llr[polar.subblock_pattern(N)] = buffer
    return llr


def _transmit(rng, A, E, rnti):
    K, N, _ = polar.code_params(A, E)
    payload = rng.integers(0, 2, A)
    c = polar.crc_attach(payload, rnti)
    return K, N, c, polar.encode(c, K, N, E)


def bler(A, level, L, ebn0_db, trials, rng, kind="fixed", scale=DEFAULT_SCALE, rnti=0x1234, exact=False):
    """Block errors of kind 'fixed' (the model decoder) or 'float' (reference SCL).

    A block is in error unless the decode is a HIT for the sent RNTI with the
    sent bits.
    """
    E = 108 * level
    sigma = noise_sigma(ebn0_db, A, E)
    errors = 0
    for _ in range(trials):
        K, N, c, code = _transmit(rng, A, E, rnti)
        received = (1.0 - 2.0 * code) + rng.normal(0.0, sigma, E)
        frozen = polar.frozen_mask(K, N, E)
        wanted = c[polar.interleaver(K)]
        if kind == "fixed":
            soft = np.clip(np.rint(received * scale / sigma), -127, 127).astype(np.int64)
            out = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L, [(0, rnti)])
            good = out.result == "HIT" and np.array_equal(out.bits, wanted)
        else:
            llr = rate_recover_float(2.0 * received / sigma ** 2, K, N, E)
            out = reference.scl_decode(llr, frozen, K, A, L, [(0, rnti)], exact=exact)
            good = out.result == "HIT" and np.array_equal(out.bits, wanted)
        errors += int(not good)
    return Count(errors, trials)


def false_detection(A, level, L, trials, rng, rntis=((0, 0x1234),), crc_bits=24, scale=DEFAULT_SCALE):
    """HITs of the fixed-point decoder on noise-only candidates.

    crc_bits below 24 checks only the first crc_bits CRC bits, for a cheap
    check of the L x 2^-crc_bits law.
    """
    E = 108 * level
    K, N, _ = polar.code_params(A, E)
    frozen = polar.frozen_mask(K, N, E)
    hits = 0
    for _ in range(trials):
        soft = np.clip(np.rint(rng.normal(0.0, 1.0, E) * scale), -127, 127).astype(np.int64)
        out = decoder.decode(polar.rate_recover(soft, K, N, E), frozen, K, A, L, list(rntis), crc_bits=crc_bits)
        hits += int(out.result == "HIT")
    return Count(hits, trials)


def false_detection_bound(L, rnti_count, crc_bits=24):
    """L x (RNTIs checked) x 2^-crc_bits per candidate."""
    return L * rnti_count * 2.0 ** -crc_bits


def wake_up_steady(rng, windows, ebn0_db, budget=1, level_log2=3, m=0, scale=DEFAULT_SCALE):
    """Wake-up search on a steady pattern with the block model.

    One wake-up occasion per window, with the 2_6 DCI always on the same
    candidate (aggregation level 2^level_log2, index m) of a wake-up set
    with 2, 2 and 1 candidates at aggregation levels 2, 4 and 8, sent over
    AWGN at Eb/N0. Returns (decodes per occasion, Count of missed windows),
    where a window is missed unless its decision comes from the wake hit.
    """
    from . import block as block_mod
    from . import candidates, config, fetch, scramble

    cfg = config.Config(list_size=8, cell_id=1, c_rnti=0x1234)
    cfg.wake = config.WakeCfg(enable=True, budget=budget, default_wake=False)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True, class_mask=1,
                                                 rnti_mask=1, num_candidates=[0, 2, 2, 1, 0])
    cfg.size_classes[0] = config.ClassCfg(payload_size=20, rnti_mask=1, wake_position=0, dormancy_bits=2)
    cfg.rntis[0] = config.RntiCfg(True, True, 0x0ABC)
    model = block_mod.Block()
    for address, value in cfg.to_registers().items():
        model.apb_write(address, value)
    model.apb_write(block_mod.REG_CTRL, 1)
    model.drain()

    misses = 0
    for window in range(windows):
        cmd = config.Command(tag=window & 0xFF, slot=window % 10, search_space_mask=1, wake_occasion=True,
                             window_tag=window & 0xFF, window_last=True)
        occasion = candidates.generate(cfg, cmd)
        target = [c for c in occasion.decodes() if c.al_log2 == level_log2 and c.m == m][0]
        E = 108 * target.level
        sigma = noise_sigma(ebn0_db, 20, E)
        image = np.clip(np.rint(rng.normal(0.0, scale, (fetch.BUFFER_BEATS, fetch.LLRS_PER_BEAT))),
                        -128, 127).astype(np.int8)
        payload = rng.integers(0, 2, 20)
        K, N, _ = polar.code_params(20, E)
        bits = scramble.scramble_bits(polar.encode(polar.crc_attach(payload, 0x0ABC), K, N, E),
                                      occasion.c_init_common)
        received = (1.0 - 2.0 * bits) + rng.normal(0.0, sigma, E)
        fetch.write_candidate(image, cfg, cmd, target.first_cce, target.al_log2,
                              np.clip(np.rint(received * scale / sigma), -128, 127).astype(np.int8))
        model.llr_buffer = image
        cmd0, cmd1 = cmd.to_registers()
        model.apb_write(block_mod.REG_CMD0, cmd0)
        model.apb_write(block_mod.REG_CMD1, cmd1)
        model.apb_write(block_mod.REG_CMD_PUSH, 1)
        model.drain()
        decision = model.decisions[-1]
        misses += int(not decision.from_hit or decision.wake != bool(payload[0]))
    return len(model.trials) / windows, Count(misses, windows)
