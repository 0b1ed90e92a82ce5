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

from . import decoder, polar, reference, scramble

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


# Batched channel for the compiled decoders
def esn0_sigma(esn0_db):
    """Noise standard deviation per real dimension for unit-amplitude bits at Es/N0 per QPSK symbol."""
    return float(np.sqrt(10.0 ** (-esn0_db / 10.0)))


def _quantize(values):
    """Round and clip to the 8-bit buffer range in place, as int16."""
    np.rint(values, out=values)
    np.clip(values, -128, 127, out=values)
    return values.astype(np.int16)


def _affine(function, A):
    """Offset and generator rows of a GF(2) affine map of an A-bit payload."""
    offset = np.asarray(function(np.zeros(A, dtype=int)), dtype=np.int64) & 1
    rows = []
    for i in range(A):
        unit = np.zeros(A, dtype=int)
        unit[i] = 1
        rows.append((np.asarray(function(unit), dtype=np.int64) & 1) ^ offset)
    return offset.astype(np.int32), np.array(rows, dtype=np.int32)


class Channel:
    """One payload size on one aggregation level, as the statistics runs send it.

    Payloads get their CRC masked with rnti, are polar encoded, rate matched and
    scrambled with c_init through the model's own functions, whose affine maps
    are taken once and then applied to whole batches.
    """

    def __init__(self, A, level, rnti, c_init, scale=DEFAULT_SCALE):
        self.A = A
        self.level = level
        self.E = 108 * level
        self.K, self.N, self.mode = polar.code_params(A, self.E)
        self.frozen = polar.frozen_mask(self.K, self.N, self.E)
        self.pattern = polar.interleaver(self.K)
        self.rnti = rnti
        self.c_init = c_init
        self.scale = scale
        self.scrambling = scramble.sequence(c_init, self.E).astype(np.int32)
        self.crc_offset, self.crc_rows = _affine(lambda a: polar.crc_attach(a, rnti), A)
        self.code_offset, self.code_rows = _affine(
            lambda a: polar.encode(polar.crc_attach(a, rnti), self.K, self.N, self.E), A)
        self.signs = (1 - 2 * self.scrambling).astype(np.int16)

        # Codeword position of every rate-recovery buffer entry, and its inverse
        positions = polar.subblock_pattern(self.N)
        self.inverse = np.argsort(positions)
        source = np.full(self.N, self.E)
        if self.mode == "puncturing":
            source[self.N - self.E:] = np.arange(self.E)
        elif self.mode == "shortening":
            source[:self.E] = np.arange(self.E)
        self.gather = source[self.inverse]

    def encode(self, payloads):
        """CRC-attached words (payload order) and rate-matched code bits of a (T, A) batch."""
        c = (payloads @ self.crc_rows + self.crc_offset) & 1
        code = (payloads @ self.code_rows + self.code_offset) & 1
        return c, code

    def send(self, rng, count, esn0_db):
        """Random payloads over AWGN: (payloads, wanted bits in decode order, received values)."""
        payloads = rng.integers(0, 2, (count, self.A)).astype(np.int32)
        c, code = self.encode(payloads)
        sent = code ^ self.scrambling
        received = (1.0 - 2.0 * sent) + rng.normal(0.0, esn0_sigma(esn0_db), (count, self.E))
        return payloads, c[:, self.pattern], received

    def soft_bits(self, received, sigma):
        """8-bit buffer values round(scale y / sigma), clipped to -128..127."""
        return _quantize(received * (self.scale / sigma))

    def fixed_llrs(self, soft):
        """Descramble and rate recover a (T, E) batch of buffer values as the model does."""
        values = np.maximum(np.asarray(soft, dtype=np.int16), scramble.LLR_MIN) * self.signs
        return self._recover(values, polar.LLR_MAX).astype(np.int16)

    def float_llrs(self, received, sigma):
        """Exact channel LLRs 2y / sigma^2, descrambled and rate recovered without clipping."""
        return self._recover(2.0 * received / sigma ** 2 * self.signs, None)

    def _recover(self, values, clip):
        count = values.shape[0]
        if self.mode == "repetition":
            buffer = np.zeros((count, self.N), dtype=np.int32 if clip is not None else values.dtype)
            for start in range(0, self.E, self.N):
                width = min(self.N, self.E - start)
                buffer[:, :width] += values[:, start:start + width]
            if clip is not None:
                buffer = np.clip(buffer, -clip, clip)
            return buffer[:, self.inverse]

        # Puncturing and shortening gather from the soft bits and one fill column
        fill = 0 if self.mode == "puncturing" else (polar.LLR_MAX if clip is not None else SHORTENED_LLR)
        padded = np.empty((count, self.E + 1), dtype=values.dtype)
        padded[:, :self.E] = values
        padded[:, self.E] = fill
        return padded[:, self.gather]

    def noise_llrs(self, rng, count):
        """Noise-only candidates: buffer values round(scale n) with unit-variance n."""
        noise = rng.standard_normal((count, self.E))
        noise *= self.scale
        return self.fixed_llrs(_quantize(noise))


def bler_batch(channel, L, esn0_db, count, rng, floating=True):
    """Paired block errors of the compiled fixed-point and floating-point decoders.

    Returns two bool arrays (the second None without floating); a block is in
    error unless the decode is a HIT for the sent RNTI with the sent bits.
    """
    from . import fastdec

    sigma = esn0_sigma(esn0_db)
    rntis = [(0, channel.rnti)]
    fixed = fastdec.FixedDecoder(channel.frozen, channel.K, channel.A, L, rntis)
    _, wanted, received = channel.send(rng, count, esn0_db)
    out = fixed.decode(channel.fixed_llrs(channel.soft_bits(received, sigma)))
    fixed_error = (out["result"] != 0) | np.any(out["bits"] != wanted, axis=1)
    if not floating:
        return fixed_error, None
    out = fastdec.FloatDecoder(channel.frozen, channel.K, channel.A, L, rntis).decode(
        channel.float_llrs(received, sigma))
    float_error = (out["result"] != 0) | np.any(out["bits"] != wanted, axis=1)
    return fixed_error, float_error


def noise_rntis(rnti, count):
    """RNTI set of count entries for noise-only runs, the first being rnti."""
    return [(index, (rnti + 0x111 * index) & 0xFFFF) for index in range(count)]


def noise_batch(channel, L, rnti_count, count, rng, crc_bits=24):
    """HITs of the compiled fixed-point decoder on count noise-only candidates."""
    from . import fastdec

    fixed = fastdec.FixedDecoder(channel.frozen, channel.K, channel.A, L, noise_rntis(channel.rnti, rnti_count),
                                 crc_bits=crc_bits)
    out = fixed.decode(channel.noise_llrs(rng, count))
    return int(np.sum(out["result"] == 0))


# Wake-up on a steady pattern
class FastModelDecoder:
    """Stand-in for the decoder module inside the block model, backed by the compiled decoder.

    decode() takes the arguments of decoder.decode and returns an Outcome with
    the same result, list index, RNTI entry, metric, decoded bits and
    selection count, which is all the block model reads.
    """

    def __init__(self):
        self.decoders = {}

    def decode(self, llr, frozen, K, A, L, rntis, early_stop=True):
        from . import fastdec

        frozen = np.asarray(frozen, dtype=bool)
        entries = tuple(sorted((int(index), int(value)) for index, value in rntis))
        key = (frozen.tobytes(), K, A, L, entries, early_stop)
        if key not in self.decoders:
            self.decoders[key] = fastdec.FixedDecoder(frozen, K, A, L, entries, early_stop=early_stop)
        out = self.decoders[key].decode(np.asarray(llr).reshape(1, -1))
        result = fastdec.RESULTS[int(out["result"][0])]
        if result != "HIT":
            return decoder.Outcome(result, selections=int(out["selections"][0]))
        index = int(out["rnti"][0])
        return decoder.Outcome("HIT", rnti_idx=index, metric=int(out["metric"][0]),
                               bits=out["bits"][0].astype(int), rnti_value=dict(entries)[index],
                               path=int(out["path"][0]), selections=int(out["selections"][0]))


def wake_command(window):
    """Occasion command of window number window: one wake-up occasion per window."""
    from .config import Command

    return Command(tag=window & 0xFF, slot=(2 * window) % 20, coreset=0, search_space_mask=0b1,
                   llr_base=64 * (window % 8), wake_occasion=True, window_tag=window & 0xFF, window_last=True)


def wake_image(rng, cfg, cmd, target, payload, rnti, esn0_db, scale=DEFAULT_SCALE):
    """LLR buffer rows of one occasion: AWGN on every soft bit of the CORESET, the DCI on target.

    Soft bits are round(scale y / sigma) clipped to 8 bits, so noise-only soft
    bits are round(scale n) with unit-variance n. Returns (rows, buffer).
    """
    from . import candidates, fetch

    cs = cfg.coresets[cmd.coreset]
    beats = cs.duration * cs.row_stride
    sigma = esn0_sigma(esn0_db)
    buffer = fetch.new_buffer()
    rows = np.arange(cmd.llr_base, cmd.llr_base + beats) % fetch.BUFFER_BEATS
    noise = rng.normal(0.0, scale, (beats, fetch.LLRS_PER_BEAT))
    buffer[rows] = np.clip(np.rint(noise), -128, 127).astype(np.int8)
    occasion = candidates.generate(cfg, cmd)
    A = cfg.size_classes[target.size_class].payload_size
    E = 108 * target.level
    K, N, _ = polar.code_params(A, E)
    c_init = occasion.c_init_ue if target.ue_scrambling else occasion.c_init_common
    sent = scramble.scramble_bits(polar.encode(polar.crc_attach(payload, rnti), K, N, E), c_init)
    received = (1.0 - 2.0 * sent) + rng.normal(0.0, sigma, E)
    soft = np.clip(np.rint(received * (scale / sigma)), -128, 127).astype(np.int8)
    fetch.write_candidate(buffer, cfg, cmd, target.first_cce, target.al_log2, soft)
    return rows, buffer


@dataclass
class WakeCount:
    windows: int = 0
    decodes: int = 0
    misses: int = 0
    false_decisions: int = 0


def wake_steady(cfg, placement, ps_rnti, windows, esn0_db, rng, first_window=0, fast=True):
    """Wake-up mode and full search on the same noisy occasions of a steady pattern.

    Every window has one wake-up occasion whose 2_6 DCI sits on the decode
    placement = (search space set, AL log2, m). Two block models get the same
    LLR images, one with wake-up handling enabled and one with it disabled
    (full search). A window is missed unless the PS-RNTI hit on the DCI's
    candidate with the sent payload is found. Returns (wake WakeCount, full
    WakeCount, per-window (wake miss, full miss, wake-mode decodes)).
    """
    import copy

    from . import block as block_mod
    from . import candidates

    full_cfg = copy.deepcopy(cfg)
    full_cfg.wake.enable = False
    models = []
    for setting in (cfg, full_cfg):
        model = block_mod.Block()
        for address, value in setting.to_registers().items():
            model.apb_write(address, value)
        model.apb_write(block_mod.REG_CTRL, 1)
        model.drain()
        models.append(model)
    ps_entry = [r for r, entry in enumerate(cfg.rntis) if entry.enable and entry.ps_rnti][0]

    saved = block_mod.decoder
    if fast:
        block_mod.decoder = FastModelDecoder()
    counts = (WakeCount(), WakeCount())
    pairs = []
    try:
        for window in range(first_window, first_window + windows):
            cmd = wake_command(window)
            occasion = candidates.generate(cfg, cmd)
            target = [c for c in occasion.decodes() if (c.ss_idx, c.al_log2, c.m) == placement][0]
            A = cfg.size_classes[target.size_class].payload_size
            K, _, _ = polar.code_params(A, 108 * target.level)
            payload = rng.integers(0, 2, A)
            wanted = polar.crc_attach(payload, ps_rnti)[polar.interleaver(K)]
            _, image = wake_image(rng, cfg, cmd, target, payload, ps_rnti, esn0_db)
            missed = []
            decodes = 0
            for model, count, wake_mode in zip(models, counts, (True, False)):
                trials = len(model.trials)
                decisions = len(model.decisions)
                model.llr_buffer = image
                cmd0, cmd1 = cmd.to_registers()
                model.apb_write(block_mod.REG_CMD0, cmd0)
                model.apb_write(block_mod.REG_CMD1, cmd1)
                model.apb_write(block_mod.REG_CMD_PUSH, 1)
                model.drain()
                new = model.trials[trials:]
                found = any(t.raw_idx == target.raw_idx and t.outcome.result == "HIT"
                            and t.outcome.rnti_idx == ps_entry and np.array_equal(t.outcome.bits, wanted)
                            for t in new)
                if wake_mode:
                    hits = [d for d in model.decisions[decisions:] if d.from_hit]
                    found = found and len(hits) == 1
                    count.false_decisions += int(any(d.from_hit for d in model.decisions[decisions:]) and not found)
                else:
                    count.false_decisions += int(any(t.outcome.result == "HIT" and t.outcome.rnti_idx == ps_entry
                                                     and not (t.raw_idx == target.raw_idx
                                                              and np.array_equal(t.outcome.bits, wanted))
                                                     for t in new))
                count.windows += 1
                count.decodes += len(new)
                count.misses += int(not found)
                missed.append(not found)
                decodes = decodes or len(new)
            pairs.append((*missed, decodes))
    finally:
        block_mod.decoder = saved
    return counts[0], counts[1], pairs


def mcnemar(wake_only, full_only):
    """Exact two-sided McNemar p-value from the discordant pair counts."""
    from scipy.stats import binomtest

    discordant = wake_only + full_only
    if discordant == 0:
        return 1.0
    return float(binomtest(wake_only, discordant, 0.5).pvalue)
