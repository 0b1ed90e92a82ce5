#!/usr/bin/env python3
"""Decoder statistics CI check"""

import argparse
import sys
import time
from collections import Counter
from multiprocessing import Pool

import stats_common as sc

import numpy as np  # noqa: E402

from plw_model import decoder, fastdec, polar, reference, scramble, stats  # noqa: E402

SEED = 7321
LIST_SIZES = (1, 2, 4, 8)

# Codes of the bit-exact check: (A, aggregation level, Es/N0 near 10% BLER), covering puncturing,
# shortening and repetition. Trials run from 1 dB below that point to 1 dB above it.
EXACT_CODES = ((12, 1, -0.5), (140, 2, 4.5), (40, 4, -4.0), (24, 8, -7.5), (140, 16, -6.0))
EXACT_TRIALS = 96
EXACT_OFFSETS = (-1.0, -0.5, 0.0, 0.5, 1.0)
FLOAT_CODES = ((12, 1), (140, 2), (140, 16))
FLOAT_TRIALS = 10
OTHER_RNTI = 0x2B07

# Wake-up run of the block model with either decoder: (windows, Es/N0)
WAKE_CASE = (30, -5.5)

# Noise-only false detections with CRC bits 0 to 7 checked: (A, level, L, trials)
FALSE_CASES = ((12, 1, 8, 20000), (140, 2, 8, 10000), (12, 1, 2, 20000))
FALSE_CRC_BITS = 8

# Fixed-point BLER points: (A, level, L, Es/N0, trials, "high" or "low", measured errors, measured trials).
# The measured counts come from make stats (its CI reference points, seed 1).
BLER_CASES = (
    (12, 1, 8, -1.5, 3000, "high", 654, 6000),
    (12, 1, 8, 0.5, 12000, "low", 34, 24000),
    (140, 2, 8, 4.0, 2000, "high", 610, 4000),
    (140, 2, 8, 5.5, 6000, "low", 7, 12000),
    (140, 16, 8, -6.5, 2000, "high", 294, 4000),
    (140, 16, 8, -5.5, 6000, "low", 10, 12000),
)


def exact_job(job):
    """Compiled against model decoder on one code and list size; returns (mismatch texts, counts)."""
    A, level, base, L = job
    rng = sc.rng_for(SEED, 21, A, level, L)
    channel = stats.Channel(A, level, sc.RNTI, sc.C_INIT)
    K, N, E = channel.K, channel.N, channel.E
    problems = []
    counts = Counter()

    # Noisy transmissions and noise-only candidates through the batched channel
    rows = []
    for trial in range(EXACT_TRIALS):
        esn0 = base + EXACT_OFFSETS[trial % len(EXACT_OFFSETS)]
        payloads, wanted, received = channel.send(rng, 1, esn0)
        sigma = stats.esn0_sigma(esn0)
        soft = channel.soft_bits(received, sigma)
        if trial % 6 == 5:
            soft = np.clip(np.rint(rng.normal(0.0, stats.DEFAULT_SCALE, (1, E))), -128, 127).astype(np.int16)
        llr = channel.fixed_llrs(soft)[0]

        # Same soft bits through the model's own transmit and receive functions
        c = polar.crc_attach(payloads[0], sc.RNTI)
        batch_c, batch_code = channel.encode(payloads)
        if (not np.array_equal(c, batch_c[0]) or not np.array_equal(c[polar.interleaver(K)], wanted[0])
                or not np.array_equal(polar.encode(c, K, N, E), batch_code[0])):
            problems.append(f"A={A} L={L} trial {trial}: batched encoder differs from the model")
        model_llr = polar.rate_recover(scramble.descramble(soft[0].astype(np.int8), sc.C_INIT), K, N, E)
        if not np.array_equal(model_llr, llr):
            problems.append(f"A={A} L={L} trial {trial}: batched rate recovery differs from the model")
        rnti_sets = ([(0, sc.RNTI)], [(1, OTHER_RNTI), (3, sc.RNTI)], [(2, OTHER_RNTI)],
                     [(0, OTHER_RNTI), (1, OTHER_RNTI ^ 0xFFFF)])
        crc_bits = FALSE_CRC_BITS if trial % 6 == 5 and trial % 4 == 1 else polar.CRC_LENGTH
        rows.append((llr, rnti_sets[trial % len(rnti_sets)], trial % 3 != 2, crc_bits))

    # Decode each trial with both decoders
    for trial, (llr, rntis, early_stop, crc_bits) in enumerate(rows):
        fast = fastdec.FixedDecoder(channel.frozen, K, A, L, rntis, early_stop=early_stop,
                                    crc_bits=crc_bits).decode(llr[None, :])
        ref = decoder.decode(llr, channel.frozen, K, A, L, rntis, early_stop=early_stop, crc_bits=crc_bits)
        counts["reduced CRC"] += int(crc_bits < polar.CRC_LENGTH)
        result = fastdec.RESULTS[int(fast["result"][0])]
        counts[result] += 1
        counts["early stop"] += int(ref.result == "EARLY_STOP" and early_stop and (ref.stopped_at_bit or K) < K)
        same = result == ref.result and int(fast["selections"][0]) == ref.selections
        if ref.result == "HIT":
            same = (same and int(fast["path"][0]) == ref.path and int(fast["rnti"][0]) == ref.rnti_idx
                    and int(fast["metric"][0]) == ref.metric and np.array_equal(fast["bits"][0], ref.bits))
        if not same:
            problems.append(f"A={A} L={L} trial {trial}: compiled {result} path {fast['path'][0]} RNTI "
                            f"{fast['rnti'][0]} metric {fast['metric'][0]}, model {ref.result} path {ref.path} "
                            f"RNTI {ref.rnti_idx} metric {ref.metric}")

    # Node types the code exercises
    for kind, count in decoder.schedule(channel.frozen, L).counts.items():
        if kind in (decoder.RATE0, decoder.RATE1, decoder.REPETITION, decoder.SPC):
            counts[kind] += count
    return problems, counts


def float_job(job):
    """Compiled against the model's floating-point decoder; returns (mismatch texts, trials)."""
    A, level, L = job
    rng = sc.rng_for(SEED, 22, A, level, L)
    channel = stats.Channel(A, level, sc.RNTI, sc.C_INIT)
    problems = []
    esn0 = dict(((A, level), base) for A, level, base in EXACT_CODES)[(A, level)]
    _, _, received = channel.send(rng, FLOAT_TRIALS, esn0)
    sigma = stats.esn0_sigma(esn0)
    llrs = channel.float_llrs(received, sigma)

    # Same LLRs through the model's floating-point rate recovery
    signs = 1.0 - 2.0 * channel.scrambling
    for trial in range(FLOAT_TRIALS):
        model_llr = stats.rate_recover_float(2.0 * received[trial] / sigma ** 2 * signs, channel.K, channel.N,
                                             channel.E)
        if not np.allclose(model_llr, llrs[trial], rtol=1e-12, atol=0.0):
            problems.append(f"float A={A} L={L} trial {trial}: batched rate recovery differs from the model")

    fast = fastdec.FloatDecoder(channel.frozen, channel.K, A, L, [(0, sc.RNTI)]).decode(llrs)
    for trial in range(FLOAT_TRIALS):
        ref = reference.scl_decode(llrs[trial], channel.frozen, channel.K, A, L, [(0, sc.RNTI)], exact=True)
        result = fastdec.RESULTS[int(fast["result"][trial])]
        if (result != ref.result or not np.array_equal(fast["bits"][trial], ref.bits)
                or abs(fast["metric"][trial] - ref.metric) > 1e-9 * max(1.0, abs(ref.metric))):
            problems.append(f"float A={A} L={L} trial {trial}: compiled {result} metric {fast['metric'][trial]:.6f},"
                            f" model {ref.result} metric {ref.metric:.6f}")
    return problems, FLOAT_TRIALS


def wake_job(job):
    """Block-model wake-up run with the compiled and with the model decoder; returns both results."""
    windows, esn0 = job
    sys.path.insert(0, str(sc.ROOT / "dv" / "tests" / "cases"))
    sys.path.insert(0, str(sc.ROOT / "dv" / "top"))
    from wake_modes import PS_RNTI, config

    results = []
    for fast in (True, False):
        rng = sc.rng_for(SEED, 23)
        wake, full, pairs = stats.wake_steady(config(), (0, 2, 1), PS_RNTI, windows, esn0, rng, fast=fast)
        results.append((wake, full, pairs))
    return results


def noise_job(job):
    A, level, L, n = job
    rng = sc.rng_for(SEED, 11, A, L)
    return stats.noise_batch(sc.channel(A, level), L, 1, n, rng, crc_bits=FALSE_CRC_BITS)


def bler_job(job):
    A, level, L, esn0, n = job
    rng = sc.point_rng(SEED, 12, A, level, L, esn0)
    fixed, _ = stats.bler_batch(sc.channel(A, level), L, esn0, n, rng, floating=False)
    return int(fixed.sum())


def report(ok, text, start):
    print(f"{'PASS' if ok else 'FAIL'} {text} ({time.perf_counter() - start:.0f} s)", flush=True)
    return int(ok), int(not ok)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args()
    passed = failed = 0
    start = time.perf_counter()

    # Build the compiled decoders once, before the workers start; no compiler is a failure
    try:
        fastdec.library()
    except Exception as error:  # noqa: BLE001
        print(f"FAIL compiled decoders: {error}")
        print("0 passed, 1 failed")
        return 1
    print(f"compiled decoders built from {fastdec.SOURCE.name}", flush=True)

    with Pool(args.jobs) as pool:
        exact = pool.map_async(exact_job, [(A, level, base, L) for A, level, base in EXACT_CODES for L in LIST_SIZES])
        floating = pool.map_async(float_job, [(A, level, L) for A, level in FLOAT_CODES for L in LIST_SIZES])
        wake = pool.apply_async(wake_job, (WAKE_CASE,))
        noise = pool.map_async(noise_job, list(FALSE_CASES))
        bler = pool.map_async(bler_job, [case[:5] for case in BLER_CASES])

        # Check the false-detection law
        for (A, level, L, trials), hits in zip(FALSE_CASES, noise.get()):
            low, high = sc.clopper_pearson(hits, trials)
            bound = sc.false_bound(L, 1, FALSE_CRC_BITS)
            ok = hits > 0 and low <= bound
            result = report(ok, f"false detections A={A} AL{level} L={L}, {FALSE_CRC_BITS} CRC bits: {hits}/{trials}, "
                                f"rate {hits / trials:.4f}, 95% [{low:.4f}, {high:.4f}], bound {bound:.4f}", start)
            passed, failed = passed + result[0], failed + result[1]

        # Check each BLER point against the measured curve
        for case, errors in zip(BLER_CASES, bler.get()):
            A, level, L, esn0, trials, side, ref_errors, ref_trials = case
            ref_low, ref_high = sc.clopper_pearson(ref_errors, ref_trials)
            if side == "high":
                least = sc.fewest_errors(trials, ref_low)
                ok = errors >= least
                limit = f"at least {least} from measured {ref_errors}/{ref_trials}"
            else:
                most = sc.most_errors(trials, ref_high)
                ok = errors <= most
                limit = f"at most {most} from measured {ref_errors}/{ref_trials}"
            result = report(ok, f"BLER A={A} AL{level} L={L} {esn0:+.2f} dB ({side}): {errors}/{trials}, {limit}",
                            start)
            passed, failed = passed + result[0], failed + result[1]

        # Check the compiled decoders bit for bit against the model
        problems = []
        counts = Counter()
        for job_problems, job_counts in exact.get():
            problems += job_problems
            counts.update(job_counts)
        trials = sum(counts[name] for name in fastdec.RESULTS.values())
        for text in problems[:10]:
            print(f"  {text}")
        seen = ", ".join(f"{name} {counts[name]}" for name in ("HIT", "CRC_FAIL", "EARLY_STOP", "early stop",
                                                                 "reduced CRC",
                                                                 decoder.RATE0, decoder.RATE1, decoder.REPETITION,
                                                                 decoder.SPC))
        covered = all(counts[name] > 0 for name in ("HIT", "CRC_FAIL", "EARLY_STOP", "early stop", "reduced CRC",
                                                    decoder.RATE0,
                                                    decoder.RATE1, decoder.REPETITION, decoder.SPC))
        result = report(not problems and covered, f"compiled fixed-point decoder bit exact to the model on {trials} "
                                                  f"trials, {len(problems)} mismatches ({seen})", start)
        passed, failed = passed + result[0], failed + result[1]

        float_problems = []
        float_trials = 0
        for job_problems, count in floating.get():
            float_problems += job_problems
            float_trials += count
        for text in float_problems[:10]:
            print(f"  {text}")
        result = report(not float_problems, f"compiled floating-point decoder matches the model on {float_trials} "
                                            f"trials, {len(float_problems)} mismatches", start)
        passed, failed = passed + result[0], failed + result[1]

        # Check the block model gives the same wake-up run with either decoder
        (fast_wake, fast_full, fast_pairs), (model_wake, model_full, model_pairs) = wake.get()
        ok = fast_pairs == model_pairs and (fast_wake, fast_full) == (model_wake, model_full) and model_wake.misses > 0
        result = report(ok, f"wake-up block model with the compiled decoder matches the model decoder: {WAKE_CASE[0]} "
                            f"windows at {WAKE_CASE[1]} dB, {model_wake.decodes} and {model_full.decodes} decodes, "
                            f"{model_wake.misses} and {model_full.misses} misses", start)
        passed, failed = passed + result[0], failed + result[1]

    print(f"run time {time.perf_counter() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
