#!/usr/bin/env python3
"""Self-checks of the Plaster-WUS reference model."""

import copy
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from check_runner import check, expect, run  # noqa: E402
from plw_model import (block, candidates, config, decoder, fetch, polar, reference, scenario, scramble,  # noqa: E402
                       stimulus)

SEED = 20260101


# Code construction
@check
def code_params_values():
    # Hand-worked from TS 38.212 section 5.3.1 with n_max = 9
    cases = {
        (12, 108): (36, 128, "puncturing"),
        (40, 108): (64, 128, "shortening"),
        (12, 432): (36, 512, "puncturing"),
        (140, 216): (164, 256, "shortening"),
        (140, 432): (164, 512, "puncturing"),
        (140, 864): (164, 512, "repetition"),
        (12, 1728): (36, 512, "repetition"),
    }
    for (A, E), wanted in cases.items():
        got = polar.code_params(A, E)
        expect(got == wanted, f"code_params({A}, {E}) = {got}, want {wanted}")


@check
def frozen_set_properties():
    for A in range(12, 141):
        for level in (1, 2, 4, 8, 16):
            E = 108 * level
            K, N, mode = polar.code_params(A, E)
            if K > E:
                continue
            frozen = polar.frozen_mask(K, N, E)
            expect(int((~frozen).sum()) == K, f"A={A} E={E}: info count")
            pattern = polar.subblock_pattern(N)
            if mode == "puncturing":
                expect(frozen[pattern[: N - E]].all(), f"A={A} E={E}: punctured bit not frozen")
            if mode == "shortening":
                expect(frozen[pattern[E:]].all(), f"A={A} E={E}: shortened bit not frozen")
            if mode == "repetition":
                from py3gpp.helper import generate_5g_ranking
                _, info = generate_5g_ranking(K, N)
                expect(np.array_equal(np.sort(info), np.flatnonzero(~frozen)),
                       f"A={A} E={E}: frozen set differs from py3gpp")


@check
def encoder_matches_py3gpp():
    from py3gpp.nrPolarEncode import nrPolarEncode
    from py3gpp.nrRateMatchPolar import nrRateMatchPolar
    rng = np.random.default_rng(SEED)
    for A in (12, 41, 99, 140):
        for E in (864, 1728):
            K, N, mode = polar.code_params(A, E)
            expect(mode == "repetition", "repetition expected")
            c = rng.integers(0, 2, K)
            reference_bits = nrRateMatchPolar(nrPolarEncode(c, E, nmax=N.bit_length() - 1, iil=True), K, E)
            expect(np.array_equal(polar.encode(c, K, N, E), reference_bits), f"A={A} E={E}")


@check
def crc_syndrome_matches_py3gpp_crc():
    rng = np.random.default_rng(SEED + 1)
    for A in (12, 57, 140):
        remainder = polar.crc_remainder_table(A)
        for _ in range(5):
            rnti = int(rng.integers(0, 1 << 16))
            c = polar.crc_attach(rng.integers(0, 2, A), rnti)
            syndrome = 0
            for t in range(A, A + 24):
                syndrome ^= remainder[t]
            for i in range(A):
                if c[i]:
                    syndrome ^= remainder[A - 1 - i]
            for j in range(24):
                syndrome ^= int(c[A + j]) << (23 - j)
            expect(syndrome == rnti, f"A={A}: syndrome {syndrome:06x} != RNTI {rnti:04x}")


@check
def interleaver_places_crc_after_payload():
    for K in range(36, 165):
        A = K - 24
        remainder = polar.crc_remainder_table(A)
        pattern = polar.interleaver(K)
        position = np.empty(K, dtype=int)
        position[pattern] = np.arange(K)
        for j in range(24):
            depends = [i for i in range(A) if (remainder[A - 1 - i] >> (23 - j)) & 1]
            if depends:
                expect(position[depends].max() < position[A + j], f"K={K}: CRC bit {j} precedes a payload bit")


# Decoder
def _trial(rng, A, level, amplitude=24, noise=8, rnti=0x1234, weak=False):
    E = 108 * level
    K, N, mode = polar.code_params(A, E)
    payload = rng.integers(0, 2, A)
    c = polar.crc_attach(payload, rnti)
    e = polar.encode(c, K, N, E)
    sign = np.where(e == 0, 1, -1)
    if weak:
        # Keep magnitudes small so that no internal value saturates
        soft = sign * rng.integers(0, amplitude + 1, E) + rng.integers(-noise, noise + 1, E)
    else:
        soft = np.clip(sign * amplitude + rng.integers(-noise, noise + 1, E), -127, 127)
    return K, N, mode, c, polar.rate_recover(soft, K, N, E), polar.frozen_mask(K, N, E)


@check
def encode_decode_every_mode_and_list_size():
    rng = np.random.default_rng(SEED + 2)
    seen = set()
    for A in (12, 40, 75, 140):
        for level in (1, 2, 4, 8, 16):
            if A + 24 > 108 * level:
                continue
            for L in (1, 2, 4, 8):
                K, N, mode, c, llr, frozen = _trial(rng, A, level)
                out = decoder.decode(llr, frozen, K, A, L, [(2, 0x0F0F), (6, 0x1234)])
                expect(out.result == "HIT" and out.rnti_idx == 6,
                       f"A={A} AL{level} L={L}: {out.result} {out.rnti_idx}")
                expect(np.array_equal(out.bits, c[polar.interleaver(K)]), f"A={A} AL{level} L={L}: bits")
                seen.add((N, mode))
    for wanted in ((128, "puncturing"), (128, "shortening"), (256, "puncturing"), (256, "shortening"),
                   (512, "puncturing"), (512, "repetition")):
        expect(wanted in seen, f"{wanted} not covered")


@check
def fixed_point_matches_float_sc():
    rng = np.random.default_rng(SEED + 3)
    compared = 0
    for _ in range(800):
        A = int(rng.choice([12, 30]))
        K, N, mode, c, llr, frozen = _trial(rng, A, 1, amplitude=2, noise=1, weak=True)
        if mode != "puncturing":
            continue
        fixed = decoder.decode(llr, frozen, K, A, 1, [(0, 0x1234)], early_stop=False)
        floating = reference.scl_decode(llr, frozen, K, A, 1, [(0, 0x1234)])
        # Skip saturated runs and SPC ties, where both decisions are equally likely
        if floating.peak > 127 or fixed.ties:
            continue
        compared += 1
        expect(np.array_equal(fixed.final_bits[0], floating.bits), f"A={A} N={N}: decisions differ")
    print(f"    {compared} unsaturated trials compared")
    expect(compared >= 50, "too few unsaturated trials")


@check
def list_decoder_matches_float_scl_at_high_snr():
    rng = np.random.default_rng(SEED + 4)
    for L in (2, 4, 8):
        for A in (12, 140):
            K, N, mode, c, llr, frozen = _trial(rng, A, 8, amplitude=6, noise=9)
            fixed = decoder.decode(llr, frozen, K, A, L, [(0, 0x1234)])
            floating = reference.scl_decode(llr, frozen, K, A, L, [(0, 0x1234)])
            expect(fixed.result == floating.result == "HIT", f"L={L} A={A}: {fixed.result} {floating.result}")
            expect(np.array_equal(fixed.bits, floating.bits), f"L={L} A={A}: bits")


@check
def two_passing_paths_pick_lowest_list_index():
    rng = np.random.default_rng(SEED + 13)
    found = 0
    for A, level in ((12, 2), (40, 4), (140, 8)):
        result = stimulus.two_passing_soft_bits(rng, A, level)
        if result is None:
            continue
        found += 1
        _, _, outcome = result
        expect(outcome.result == "HIT" and (outcome.path, outcome.rnti_idx) == outcome.passing[0],
               f"A={A}: winner {outcome.path}, {outcome.rnti_idx} of {outcome.passing}")
        expect(outcome.passing[0][0] < outcome.passing[1][0] or outcome.passing[0][1] < outcome.passing[1][1],
               "passing pairs are ordered by list index, then RNTI entry")
    expect(found == 3, f"two passing paths found in {found} of 3 cases")


@check
def noise_gives_no_hit():
    rng = np.random.default_rng(SEED + 5)
    outcomes = {}
    for trial in range(60):
        A = int(rng.choice([12, 140]))
        E = 432
        K, N, _ = polar.code_params(A, E)
        soft = rng.integers(-40, 41, E)
        out = decoder.decode(polar.rate_recover(soft, K, N, E), polar.frozen_mask(K, N, E), K, A, 8,
                             [(0, 0x1234)])
        outcomes[out.result] = outcomes.get(out.result, 0) + 1
        expect(out.result != "HIT", f"trial {trial}: false detection on noise")
    print(f"    noise outcomes {outcomes}")
    expect(outcomes.get("EARLY_STOP", 0) > 0, "early stop never seen on noise")


@check
def false_detection_with_eight_crc_bits():
    from plw_model import stats
    rng = np.random.default_rng(SEED + 15)
    count = stats.false_detection(12, 1, 8, 800, rng, crc_bits=8)
    low, high = count.bounds()
    bound = stats.false_detection_bound(8, 1, 8)
    print(f"    {count.errors}/{count.trials} false detections, 95% interval [{low:.4f}, {high:.4f}], "
          f"bound {bound:.4f}")
    expect(count.errors > 0, "no false detection at all with 8 CRC bits")
    expect(low <= bound, "false detections significantly above L x 2^-8")


@check
def fixed_point_bler_near_float():
    from plw_model import stats
    rng = np.random.default_rng(SEED + 16)
    fixed = stats.bler(12, 1, 8, 5.5, 300, rng, kind="fixed")
    floating = stats.bler(12, 1, 8, 5.25, 300, rng, kind="float")
    print(f"    A = 12 AL1 L = 8: fixed {fixed.errors}/300 at 5.5 dB, float {floating.errors}/300 at 5.25 dB")
    expect(fixed.bounds()[0] <= floating.bounds()[1], "fixed point more than 0.25 dB behind float")


@check
def early_stop_matches_full_run():
    rng = np.random.default_rng(SEED + 6)
    for _ in range(20):
        A = int(rng.choice([12, 80, 140]))
        K, N, mode, c, llr, frozen = _trial(rng, A, 4, amplitude=3, noise=12)
        for L in (1, 8):
            quick = decoder.decode(llr, frozen, K, A, L, [(1, 0x1234), (3, 0x0001)])
            full = decoder.decode(llr, frozen, K, A, L, [(1, 0x1234), (3, 0x0001)], early_stop=False)
            expect(quick.result == full.result and quick.rnti_idx == full.rnti_idx and quick.metric == full.metric,
                   f"A={A} L={L}: {quick.result} vs {full.result}")


@check
def decode_time_n512_l8():
    rng = np.random.default_rng(SEED + 7)
    K, N, mode, c, llr, frozen = _trial(rng, 140, 16, amplitude=4, noise=10)
    start = time.perf_counter()
    decoder.decode(llr, frozen, K, 140, 8, [(0, 0x1234)], early_stop=False)
    elapsed = time.perf_counter() - start
    print(f"    N = 512, L = 8 decode took {elapsed * 1000:.0f} ms")
    expect(elapsed < 1.0, "decode slower than one second")


@check
def schedule_counts():
    K, N, mode = polar.code_params(140, 1728)
    frozen = polar.frozen_mask(K, N, 1728)
    plan = decoder.schedule(frozen, 8)
    leaves = [node for node in plan.nodes if node[0] != decoder.SPLIT]
    expect(sum(size for _, _, size in leaves) == N, "leaves do not tile the code")
    offsets = [offset for _, offset, _ in leaves]
    expect(offsets == sorted(offsets), "walk order")
    print(f"    worst trial: {plan.counts}")


# Candidates, scrambling and fetch
@check
def hashing_hand_values():
    # Worked by hand from TS 38.213 section 10.1 (D = 65537, n_CI = 0)
    expect(candidates.y_value(0, 0, 1) == 39827, "Y for CORESET 0, slot 0, C-RNTI 1")
    expect(candidates.y_value(1, 0, 0x4601) == 12042, "Y for CORESET 1, slot 0, C-RNTI 0x4601")
    for coreset, factor in enumerate((39827, 39829, 39839)):
        y = 0x2B3C
        for slot in range(80):
            y = factor * y % 65537
            expect(candidates.y_value(coreset, slot, 0x2B3C) == y, f"recursion at CORESET {coreset} slot {slot}")
    expect([candidates.first_cce(4, m, 2, 24, 39827) for m in range(2)] == [20, 8], "AL4 in 24 CCEs")
    expect([candidates.first_cce(8, m, 2, 24, 39827) for m in range(2)] == [16, 0], "AL8 wraps to CCE 0")
    expect([candidates.first_cce(4, m, 4, 16, 0) for m in range(4)] == [0, 4, 8, 12], "common AL4")


def _base_config():
    cfg = config.Config(list_size=4, cell_id=101, c_rnti=0x4601)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=8, duration=2, interleaved=True, bundle_size=6,
                                        interleaver_size=2, shift_index=5, scrambling_id_valid=True,
                                        scrambling_id=777)
    cfg.coresets[1] = config.CoresetCfg(enable=True, num_groups=4, duration=1, bundle_size=6)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=1, rnti_mask=3,
                                                 num_candidates=[0, 0, 2, 1, 1])
    cfg.search_spaces[1] = config.SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=3, rnti_mask=1,
                                                 num_candidates=[2, 2, 2, 1, 0])
    cfg.search_spaces[2] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=1, rnti_mask=2,
                                                 num_candidates=[0, 0, 2, 0, 0])
    cfg.size_classes[0] = config.ClassCfg(payload_size=40, rnti_mask=3, fields=[
        config.FieldCfg(0, 4), config.FieldCfg(4, 20), config.FieldCfg(39, 1), config.FieldCfg(0, 0)])
    cfg.size_classes[1] = config.ClassCfg(payload_size=100, rnti_mask=1)
    cfg.rntis[0] = config.RntiCfg(True, False, 0x4601)
    cfg.rntis[1] = config.RntiCfg(True, False, 0xFFFF)
    return cfg


@check
def candidate_list_rules():
    cfg = _base_config()
    occasion = candidates.generate(cfg, config.Command(tag=1, slot=3, coreset=0, search_space_mask=0b111))
    expect(occasion.status == "OK", f"status {occasion.status} {occasion.error}")
    expect(occasion.raw_count == 4 + 14 + 2, f"raw count {occasion.raw_count}")
    # Set 2 repeats set 0 at AL4 with common scrambling
    for cand in occasion.candidates[18:20]:
        expect(cand.kind == "DUPLICATE" and cand.dup_of in (0, 1), f"set 2 candidate {cand}")
        owner = occasion.candidates[cand.dup_of]
        expect(owner.ss_mask & 0b101 == 0b101 and owner.rnti_mask == 0b11, "owner absorbs set and RNTIs")
    # Class 1 (K = 124) does not fit AL1
    infeasible = [cand for cand in occasion.candidates if cand.kind == "INFEASIBLE"]
    expect(len(infeasible) == 2 and all(c.size_class == 1 and c.al_log2 == 0 and c.first_cce == 0
                                        for c in infeasible), "infeasible candidates")
    expect(occasion.c_init_common == 777 and occasion.c_init_ue == (0x4601 * 65536 + 777) % (1 << 31), "c_init")
    errors = [
        (config.Command(coreset=2, search_space_mask=1), 1),
        (config.Command(slot=10, search_space_mask=1), 4),
        (config.Command(search_space_mask=0), 5),
        (config.Command(search_space_mask=0b1000), 2),
        (config.Command(search_space_mask=1, llr_base=1024 - 2 * 54 + 1), 3),
    ]
    for cmd, code in errors:
        got = candidates.generate(cfg, cmd)
        expect(got.status == "CMD_ERROR" and got.error == code, f"{cmd}: {got.status} {got.error}, want {code}")
    expect(candidates.generate(cfg, config.Command(search_space_mask=1, llr_base=1024 - 2 * 54)).status == "OK",
           "footprint at the buffer end")
    cfg.search_spaces[3] = config.SearchSpaceCfg(enable=True, coreset=0, class_mask=0b1111,
                                                 num_candidates=[8, 8, 8, 1, 0])
    expect(candidates.generate(cfg, config.Command(search_space_mask=0b1000)).error == 6, "raw limit")


@check
def scrambling_matches_py3gpp():
    from py3gpp import nrPRBS
    rng = np.random.default_rng(SEED + 8)
    for c_init in [0, 1, (1 << 31) - 1] + [int(v) for v in rng.integers(0, 1 << 31, 3)]:
        length = int(rng.integers(108, 1729))
        expect(np.array_equal(scramble.sequence(c_init, length), nrPRBS(c_init, length).astype(int)),
               f"c_init {c_init:#x}")
    soft = np.array([-128, -127, 5, 0, 100], dtype=np.int64)
    c = scramble.sequence(0x1234, 5)
    expect(np.array_equal(scramble.descramble(soft, 0x1234), np.where(c == 1, 1, -1) * -np.maximum(soft, -127)),
           "descramble")


@check
def reg_mapping_hand_values():
    cfg = config.Config()
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=4, duration=2, interleaved=True, bundle_size=2,
                                        interleaver_size=3)
    cs = cfg.coresets[0]
    # 48 REGs, 24 bundles, C = 8: CCE 0 holds bundles 0, 8 and 16
    expect(fetch.candidate_prbs(cs, 0, 0) == [(0, 0), (0, 8), (0, 16), (1, 0), (1, 8), (1, 16)], "interleaved CCE 0")
    cfg.coresets[1] = config.CoresetCfg(enable=True, num_groups=8, duration=3, bundle_size=6)
    expect(fetch.candidate_prbs(cfg.coresets[1], 3, 0) == [(s, p) for s in range(3) for p in (6, 7)],
           "non-interleaved CCE 3 in three symbols")
    cmd = config.Command(coreset=1, llr_base=10)
    addresses = fetch.llr_addresses(cfg, cmd, 3, 0)
    stride = 48 + 6
    expect(addresses[0] == (10 + (6 * 18) // 16, (6 * 18) % 16), "first soft bit")
    expect(addresses[36] == (10 + stride + (6 * 18) // 16, (6 * 18) % 16), "second symbol row")
    rng = np.random.default_rng(SEED + 9)
    for _ in range(40):
        groups = int(rng.integers(1, 46))
        duration = int(rng.integers(1, 4))
        bundle = int(rng.choice([2, 6] if duration < 3 else [3, 6]))
        size = int(rng.choice([2, 3, 6]))
        if (6 * groups * duration) % (bundle * size):
            continue
        cs = config.CoresetCfg(enable=True, num_groups=groups, duration=duration, interleaved=True,
                               bundle_size=bundle, interleaver_size=size, shift_index=int(rng.integers(0, 275)))
        mapping = fetch.bundle_map(cs)
        expect(sorted(mapping) == list(range(len(mapping))), "bundle map is a permutation")
        level = 1 << int(rng.integers(0, 5))
        if level > cs.num_cces:
            continue
        first = level * int(rng.integers(0, cs.num_cces // level))
        expect(len(fetch.candidate_prbs(cs, first, level.bit_length() - 1)) == 6 * level, "6L REGs")


@check
def register_image_round_trip():
    rng = np.random.default_rng(SEED + 17)
    for _ in range(20):
        cfg = scenario.random_config(rng, wake=bool(rng.random() < 0.5))
        expect(config.Config.from_registers(cfg.to_registers()) == cfg, "configuration round trip")
        cmd = scenario.random_command(rng, cfg, int(rng.integers(0, 256)), wake_occasion=True,
                                      window_tag=int(rng.integers(0, 256)), window_last=True)
        expect(config.Command.from_registers(*cmd.to_registers()) == cmd, "command round trip")
    model = block.Block()
    for address, mask in block.SHADOW_MASKS.items():
        model.apb_write(address, 0xFFFFFFFF)
        expect(model.apb_read(address).data == mask, f"reserved bits of {address:#x}")
    model.apb_write(0x100, 0x12345678, strb=0b0100)
    expect(model.apb_read(0x100).data == (block.SHADOW_MASKS[0x100] & ~0x00FF0000) | 0x00340000, "PSTRB")


# Block
def _program(model, cfg):
    for address, value in cfg.to_registers().items():
        expect(not model.apb_write(address, value).pslverr, f"write {address:#x}")


def _push(model, cmd, dut_pslverr=None):
    cmd0, cmd1 = cmd.to_registers()
    model.apb_write(block.REG_CMD0, cmd0)
    model.apb_write(block.REG_CMD1, cmd1)
    return model.apb_write(block.REG_CMD_PUSH, 1, dut_pslverr=dut_pslverr).pslverr


def _summary_dispositions(record, count):
    codes = {value: name for name, value in block.DISPOSITIONS.items()}
    return [codes.get((record.words[2 + i // 16] >> (4 * (i % 16))) & 0xF) for i in range(count)]


@check
def block_records_and_commit_order():
    rng = np.random.default_rng(SEED + 10)
    cfg = _base_config()
    model = block.Block()
    _program(model, cfg)
    expect(not model.apb_write(block.REG_CTRL, 1).pslverr, "commit")
    model.drain()
    cmd = config.Command(tag=7, slot=5, coreset=0, search_space_mask=0b111, llr_base=100)
    occasion = candidates.generate(cfg, cmd)
    image = stimulus.noise_buffer(rng)
    target = occasion.decodes()[3]
    payload = rng.integers(0, 2, 40)
    stimulus.place(image, cfg, cmd, target, stimulus.candidate_soft_bits(cfg, occasion, target, payload, 0xFFFF))
    model.llr_buffer = image
    expect(not _push(model, cmd), "push")

    # Commit a new list size between two commands, then change the shadow
    model.apb_write(0x100, (cfg.to_registers()[0x100] & ~0xF0) | 8 << 4)
    expect(not model.apb_write(block.REG_CTRL, 1).pslverr, "second commit")
    expect(model.apb_write(block.REG_CTRL, 1).pslverr and model.cfg_error == (15, 0), "commit while pending")
    model.apb_write(0x300, 60)
    cmd2 = config.Command(tag=8, slot=6, coreset=0, search_space_mask=0b001, llr_base=100)
    expect(not _push(model, cmd2), "push after commit")
    model.drain()

    kinds = [(record.kind, record.tag) for record in model.records]
    expect(kinds == [("DCI", 7), ("SUMMARY", 7), ("DCI", 8), ("SUMMARY", 8)], f"records {kinds}")
    dci = model.records[0].words
    expect((dci[0] >> 16) & 0x7F == target.raw_idx and (dci[0] >> 56) & 7 == 1, "raw index and RNTI entry")
    expect(dci[1] & 0xFFFF == 0xFFFF and (dci[1] >> 32) & 0xFF == 1, "RNTI value and epoch")
    sent = sum(int(b) << i for i, b in enumerate(payload))
    expect(dci[2] == sent, "payload bits")
    expect(dci[5] & 0xFFFFFFFF == int("".join(map(str, payload[:4])), 2), "field 0")
    expect(dci[5] >> 32 == int("".join(map(str, payload[4:24])), 2), "field 1")
    summary = model.records[1].words
    expect((summary[0] >> 24) & 0xFF == 1 and (summary[0] >> 40) & 0x7F == occasion.raw_count, "summary epoch, count")
    dispositions = _summary_dispositions(model.records[1], occasion.raw_count)
    for cand in occasion.candidates:
        wanted = cand.kind if cand.kind != "NORMAL" else ("HIT" if cand is target else None)
        if wanted:
            expect(dispositions[cand.raw_idx] == wanted, f"disposition {cand.raw_idx}")
    expect((model.records[3].words[0] >> 24) & 0xFF == 2, "second command uses the new epoch")
    expect(model.trials[-1].outcome.selections > 0, "trial ran")
    expect(model.releases == [7, 8], "releases")
    status = model.apb_read(block.REG_STATUS).data
    expect(status == (2 << 8 | 1 << 1 | 8 << 16), f"STATUS {status:#x}")
    expect(model.apb_read(0x300).data == 60 and model.active.size_classes[0].payload_size == 40, "shadow kept apart")


@check
def block_queue_flush_and_errors():
    model = block.Block()
    expect(model.apb_read(block.REG_ID).data == 0x504C5701, "ID")
    expect(model.apb_write(block.REG_ID, 0).pslverr and model.apb_read(0x0F0).pslverr, "PSLVERR cases")
    _program(model, _base_config())
    model.apb_write(block.REG_CTRL, 1)
    model.drain()
    results = [_push(model, config.Command(tag=t, search_space_mask=1)) for t in range(9)]
    expect(results == [False] * 8 + [True], f"overflow {results}")
    expect(model.apb_read(block.REG_INT_STATUS).data >> block.INT_QUEUE_OVERFLOW & 1, "QUEUE_OVERFLOW")
    model.apb_write(block.REG_CTRL, block.CTRL_FLUSH, flush_in_queue=5)
    model.drain()
    statuses = [(r.words[0] >> 16) & 3 for r in model.records if r.kind == "SUMMARY"]
    expect(statuses == [0, 0, 0, 2, 2, 2, 2, 2], f"flush {statuses}")
    expect(model.releases == list(range(8)), "every command released")
    _push(model, config.Command(tag=20, slot=10, search_space_mask=1))
    model.drain()
    last = model.records[-1].words[0]
    expect((last >> 16) & 3 == 1 and (last >> 20) & 0xF == 4, "SLOT_RANGE summary")
    model.apb_write(0x100, 3 << 4)
    model.apb_write(block.REG_CTRL, 1)
    expect(model.apb_read(block.REG_CFG_ERROR).data == 1, "LIST_SIZE check")


@check
def block_queue_depth():
    model = block.Block(queue_depth=4)
    _program(model, _base_config())
    model.apb_write(block.REG_CTRL, 1)
    model.drain()
    results = [_push(model, config.Command(tag=t, search_space_mask=1)) for t in range(4)]
    expect(model.apb_read(block.REG_QUEUE_STATUS).data == 4, "level 4 at depth 4")
    expect(model.apb_write(block.REG_CTRL, 1).pslverr, "commit into a full queue of four")
    results.append(_push(model, config.Command(tag=4, search_space_mask=1)))
    expect(results == [False] * 4 + [True], f"overflow at depth 4 {results}")
    expect(model.apb_read(block.REG_INT_STATUS).data >> block.INT_QUEUE_OVERFLOW & 1, "QUEUE_OVERFLOW")
    model.drain()
    expect(model.releases == list(range(4)), "four commands released")
    for depth in (0, 16):
        try:
            block.Block(queue_depth=depth)
        except ValueError:
            continue
        expect(False, f"queue depth {depth} taken")


@check
def block_list_max():
    cfg = _base_config()
    model = block.Block(list_max=2)
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, 1)
    expect(model.apb_read(block.REG_CFG_ERROR).data == 1, "list size 4 above LIST_MAX 2 accepted")
    expect(model.apb_read(block.REG_INT_STATUS).data >> block.INT_CFG_ERROR & 1, "no CFG_ERROR interrupt")
    expect(model.apb_read(block.REG_STATUS).data & 1 == 0, "refused commit left pending")
    for size, code in ((8, 1), (1, 0), (2, 0)):
        other = cfg.copy()
        other.list_size = size
        expect(block.check_config(other, 2)[0] == code, f"list size {size} with LIST_MAX 2")
    model.apb_write(0x100, (model.apb_read(0x100).data & ~0xF0) | 2 << 4)
    model.apb_write(block.REG_CTRL, 1)
    expect(model.apb_read(block.REG_CFG_ERROR).data == 0, "list size 2 refused with LIST_MAX 2")
    expect(block.check_config(cfg) == (0, 0), "list size 4 refused at the full size")


@check
def block_abort():
    rng = np.random.default_rng(SEED + 11)
    cfg = _base_config()
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, 1)
    model.llr_buffer = stimulus.noise_buffer(rng)
    _push(model, config.Command(tag=3, slot=1, search_space_mask=0b11))
    _push(model, config.Command(tag=4, slot=1, search_space_mask=0b01))
    model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 3 << 8, abort_completed=2)
    model.drain()
    summary = [r for r in model.records if r.kind == "SUMMARY"]
    expect((summary[0].words[0] >> 16) & 3 == 3 and (summary[0].words[0] >> 48) & 0x7F == 2, "aborted after two")
    names = _summary_dispositions(summary[0], (summary[0].words[0] >> 40) & 0x7F)
    expect(names.count("ABORTED") > 0 and "None" not in map(str, names), f"dispositions {names}")
    expect((summary[1].words[0] >> 16) & 3 == 0, "next command runs")


@check
def block_abort_shared_tag():
    rng = np.random.default_rng(SEED + 14)
    cfg = _base_config()
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, 1)
    model.drain()
    model.llr_buffer = stimulus.noise_buffer(rng)

    # Older command error, then older abort, then older flushed command
    _push(model, config.Command(tag=5, slot=1, search_space_mask=0))
    _push(model, config.Command(tag=5, slot=1, search_space_mask=0b01))
    model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 5 << 8, abort_completed=0)
    _push(model, config.Command(tag=6, slot=1, search_space_mask=0b01))
    _push(model, config.Command(tag=6, slot=1, search_space_mask=0b01))
    model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 6 << 8, abort_completed=1)
    model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 6 << 8, abort_completed=0)
    _push(model, config.Command(tag=7, slot=1, search_space_mask=0b01))
    model.flush(in_queue=1)
    _push(model, config.Command(tag=7, slot=1, search_space_mask=0b01))
    model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 7 << 8, abort_completed=0)
    model.drain()

    summary = [r.words[0] for r in model.records if r.kind == "SUMMARY"]
    statuses = [(words >> 16) & 3 for words in summary]
    decoded = [(words >> 48) & 0x7F for words in summary]
    expect(statuses == [1, 0, 3, 0, 2, 3], f"statuses {statuses}")
    expect(decoded[1] == decoded[3] > 0 and decoded[2] == 1 and decoded[5] == 0, f"decoded {decoded}")


@check
def block_ctrl_bits_together():
    rng = np.random.default_rng(SEED + 13)
    cfg = _base_config()
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, 1)
    model.drain()
    model.llr_buffer = stimulus.noise_buffer(rng)
    for tag in (5, 6, 7, 8):
        _push(model, config.Command(tag=tag, slot=1, search_space_mask=0b01))
    model.axi_error_injected()
    model.axi_error_seen(3)
    expect(model.apb_read(block.REG_AXI_ERROR).data == 1 | 3 << 16, "halted on slot 3")

    # Flush the two youngest, commit a new size, abort tag 6 and clear, in one write
    model.apb_write(0x300, 60 | 3 << 8)
    every = block.CTRL_FLUSH | block.CTRL_COMMIT | block.CTRL_ABORT | block.CTRL_AXI_ERROR_CLEAR
    result = model.apb_write(block.REG_CTRL, every | 6 << 8, flush_in_queue=2, abort_completed=0)
    expect(not result.pslverr, "combined write accepted")
    read = model.apb_read(block.REG_AXI_ERROR)
    expect(read.data & read.mask == 0, "HALTED cleared")
    _push(model, config.Command(tag=9, slot=1, search_space_mask=0b01))
    model.drain()
    summary = {r.tag: r.words[0] for r in model.records if r.kind == "SUMMARY"}
    statuses = [(summary[tag] >> 16) & 3 for tag in (5, 6, 7, 8, 9)]
    epochs = [(summary[tag] >> 24) & 0xFF for tag in (5, 6, 7, 8, 9)]
    expect(statuses == [0, 3, 2, 2, 0], f"statuses {statuses}")
    expect(epochs == [1, 1, 1, 1, 2], f"the flushed commands keep the old epoch {epochs}")

    # A refused commit leaves the other bits acting
    _push(model, config.Command(tag=10, slot=1, search_space_mask=0b01))
    _push(model, config.Command(tag=11, slot=1, search_space_mask=0b01))
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    result = model.apb_write(block.REG_CTRL, every | 10 << 8, flush_in_queue=1, abort_completed=0)
    expect(result.pslverr and model.apb_read(block.REG_CFG_ERROR).data == block.CFG_PENDING,
           "second commit refused with code 15")
    model.drain()
    summary = {r.tag: r.words[0] for r in model.records if r.kind == "SUMMARY"}
    statuses = [(summary[tag] >> 16) & 3 for tag in (10, 11)]
    expect(statuses == [3, 2], f"abort and flush beside a refused commit {statuses}")


@check
def block_wake_up_windows():
    rng = np.random.default_rng(SEED + 12)
    cfg = config.Config(list_size=2, cell_id=5, c_rnti=0x1111)
    cfg.wake = config.WakeCfg(enable=True, budget=1, default_wake=True)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True, class_mask=1,
                                                 rnti_mask=0b11, num_candidates=[0, 2, 2, 1, 0])
    cfg.size_classes[0] = config.ClassCfg(payload_size=20, rnti_mask=0b11, wake_position=3, dormancy_bits=2)
    cfg.rntis[0] = config.RntiCfg(True, True, 0x0ABC)
    cfg.rntis[1] = config.RntiCfg(True, False, 0x0DEF)
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, 1)
    model.drain()

    def occasion(tag, window, last, send):
        cmd = config.Command(tag=tag, slot=tag % 10, search_space_mask=1, wake_occasion=True, window_tag=window,
                             window_last=last)
        occ = candidates.generate(cfg, cmd)
        image = stimulus.noise_buffer(rng)
        payload = None
        if send is not None:
            index, rnti = send
            payload = rng.integers(0, 2, 20)
            cand = occ.decodes()[index]
            stimulus.place(image, cfg, cmd, cand, stimulus.candidate_soft_bits(cfg, occ, cand, payload, rnti))
        model.llr_buffer = image
        _push(model, cmd)
        before = len(model.trials)
        model.drain()
        return payload, len(model.trials) - before, _summary_dispositions(model.records[-1], occ.raw_count)

    # Window 1: empty history, full search finds the hit on the last candidate
    payload, tries, names = occasion(1, 1, False, (4, 0x0ABC))
    expect(tries == 5 and names[-1] == "HIT", f"window 1: {tries} {names}")
    decision = model.decisions[-1]
    expect(decision.from_hit and decision.wake == bool(payload[3]) and
           decision.dormancy == int(payload[4]) | int(payload[5]) << 1, "decision from hit")
    expect((model.records[-2].words[7] & 1) == 1, "DCI record carries the decision")
    # Same window again: WINDOW for every candidate
    _, tries, names = occasion(2, 1, True, None)
    expect(tries == 0 and set(names) == {"WINDOW"} and len(model.decisions) == 1, f"window 1 again: {names}")
    # Window 2: history first, one try under the budget
    _, tries, names = occasion(3, 2, False, (4, 0x0ABC))
    expect(tries == 1 and names[4] == "HIT" and names[:4] == ["FOUND"] * 4, f"window 2: {tries} {names}")
    # Window 3: nothing sent, budget of one, then the default at the last occasion
    _, tries, names = occasion(4, 3, True, None)
    expect(tries == 1 and names.count("BUDGET") == 4, f"window 3: {tries} {names}")
    default = model.decisions[-1]
    expect(not default.from_hit and default.wake and default.window_tag == 3, "default decision")
    # Window 4: a normal RNTI hit on a wake-up candidate is reported and the search goes on
    _, tries, names = occasion(5, 4, True, (0, 0x0DEF))
    expect(names[0] == "HIT" and tries == 5, f"window 4: {tries} {names}")
    expect([d.window_tag for d in model.decisions] == [1, 2, 3, 4], "one decision per window")



@check
def block_abort_window():
    rng = np.random.default_rng(SEED + 15)
    cfg = config.Config(list_size=2, cell_id=5, c_rnti=0x1111)
    cfg.wake = config.WakeCfg(enable=True, budget=0, default_wake=True)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=8, duration=1, bundle_size=6)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True, class_mask=1,
                                                 rnti_mask=0b01, num_candidates=[0, 2, 2, 1, 0])
    cfg.search_spaces[1] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b10,
                                                 rnti_mask=0b10, num_candidates=[0, 0, 1, 1, 0])
    cfg.size_classes[0] = config.ClassCfg(payload_size=20, rnti_mask=0b01, wake_position=3, dormancy_bits=2)
    cfg.size_classes[1] = config.ClassCfg(payload_size=30, rnti_mask=0b10)
    cfg.rntis[0] = config.RntiCfg(True, True, 0x0ABC)
    cfg.rntis[1] = config.RntiCfg(True, False, 0x0DEF)
    decided = block.Block()
    _program(decided, cfg)
    decided.apb_write(block.REG_CTRL, 1)
    decided.drain()

    # Decide window 1 with a wake hit
    cmd = config.Command(tag=1, slot=1, search_space_mask=1, wake_occasion=True, window_tag=1)
    occ = candidates.generate(cfg, cmd)
    image = stimulus.noise_buffer(rng)
    cand = occ.decodes()[0]
    payload = rng.integers(0, 2, 20)
    stimulus.place(image, cfg, cmd, cand, stimulus.candidate_soft_bits(cfg, occ, cand, payload, 0x0ABC))
    decided.llr_buffer = image
    _push(decided, cmd)
    decided.drain()
    expect(len(decided.decisions) == 1, "window 1 decided by the hit")

    def aborted(mask, completed, window):
        model = copy.deepcopy(decided)
        model.llr_buffer = stimulus.noise_buffer(rng)
        cmd = config.Command(tag=2, slot=2, search_space_mask=mask, wake_occasion=True, window_tag=1)
        _push(model, cmd)
        model.apb_write(block.REG_CTRL, block.CTRL_ABORT | 2 << 8, abort_completed=completed, abort_window=window)
        model.drain()
        summary = model.records[-1]
        names = _summary_dispositions(summary, candidates.generate(cfg, cmd).raw_count)
        return (summary.words[0] >> 16) & 3, names, model.mismatches

    # 2_6 candidates only: only the caller can place the abort against the first try
    try:
        aborted(0b01, 0, None)
    except ValueError:
        pass
    else:
        raise AssertionError("an abort that cannot be placed against the first try was taken")
    status, names, _ = aborted(0b01, 0, False)
    expect(status == 3 and names == ["ABORTED"] * 5, f"abort before the first try: {names}")
    status, names, _ = aborted(0b01, 0, True)
    expect(status == 3 and names == ["WINDOW"] * 5, f"abort after the first try: {names}")

    # Two normal decodes: the last normal outcome places the abort after the first try
    status, names, _ = aborted(0b11, 2, None)
    expect(status == 3 and names[:5] == ["WINDOW"] * 5 and "ABORTED" not in names, f"after both outcomes: {names}")
    status, names, _ = aborted(0b11, 1, True)
    expect(names[:5] == ["WINDOW"] * 5 and names[5:].count("ABORTED") == 1, f"after one outcome: {names}")
    status, names, _ = aborted(0b11, 1, False)
    expect(names.count("ABORTED") == 6, f"before the first try: {names}")
    _, _, mismatches = aborted(0b11, 2, False)
    expect(len(mismatches) == 1, "an abort placed before the first try after the last normal outcome")


@check
def block_random_occasions():
    rng = np.random.default_rng(SEED + 14)
    sent_total = 0
    found_total = 0
    for trial in range(12):
        wake = trial % 3 == 2
        cfg = scenario.random_config(rng, wake=wake)
        expect(block.check_config(cfg) == (0, 0), f"trial {trial}: random configuration refused")
        model = block.Block()
        _program(model, cfg)
        expect(not model.apb_write(block.REG_CTRL, 1).pslverr and model.cfg_error == (0, 0), "commit")
        model.drain()
        commands = []
        for k in range(3):
            cmd = scenario.random_command(rng, cfg, 16 * trial + k, wake_occasion=wake, window_tag=k // 2,
                                          window_last=k % 2 == 1)
            occasion = candidates.generate(cfg, cmd)
            image = stimulus.noise_buffer(rng)
            sent = []
            used = set()
            for cand in occasion.decodes() if occasion.status == "OK" else []:
                cces = set(range(cand.first_cce, cand.first_cce + cand.level))
                if cand.wake or cces & used or rng.random() < 0.5:
                    continue
                used |= cces
                entry = int(rng.choice([r for r in range(8) if cand.rnti_mask >> r & 1]))
                payload = scenario.random_payload(rng, cfg, cand)
                stimulus.place(image, cfg, cmd, cand,
                               stimulus.candidate_soft_bits(cfg, occasion, cand, payload, cfg.rntis[entry].value))
                sent.append((cand.raw_idx, entry, payload))
            model.llr_buffer = image
            expect(not _push(model, cmd), "push")
            commands.append((cmd, occasion, sent))
        model.drain()

        summaries = [record for record in model.records if record.kind == "SUMMARY"]
        expect(len(summaries) == 3 and model.releases == [cmd.tag for cmd, _, _ in commands],
               f"trial {trial}: one summary and one release per command")
        for (cmd, occasion, sent), summary in zip(commands, summaries):
            count = (summary.words[0] >> 40) & 0x7F
            expect(count == occasion.raw_count, "raw count")
            names = _summary_dispositions(summary, 96)
            expect(None not in names[:count] and set(names[count:]) <= {None}, "one disposition per candidate")
            decoded = sum(name in ("HIT", "CRC_FAIL", "EARLY_STOP") for name in names)
            expect((summary.words[0] >> 48) & 0x7F == decoded, "decoded count")
            dci = {(r.words[0] >> 16) & 0x7F: r for r in model.records if r.kind == "DCI" and r.tag == cmd.tag}
            expect((summary.words[0] >> 56) & 0x7F == len(dci), "hit count")
            for raw_idx, entry, payload in sent:
                sent_total += 1
                record = dci.get(raw_idx)
                expect(record is not None, f"trial {trial} tag {cmd.tag}: DCI on raw {raw_idx} not found")
                bits = sum(int(b) << i for i, b in enumerate(payload))
                got = record.words[2] | record.words[3] << 64 | record.words[4] << 128
                expect(got == bits and (record.words[0] >> 56) & 7 == entry, "payload and RNTI entry")
                found_total += 1
    print(f"    {found_total} of {sent_total} sent DCIs found")
    expect(sent_total >= 20, "too few DCIs sent")


@check
def block_occ_done_behind_halt():
    model = block.Block()
    model.apb_write(block.REG_RING_SIZE, 3)
    _push(model, config.Command(tag=1))
    model.drain()
    model.apb_write(block.REG_INT_STATUS, 1 << block.INT_OCC_DONE)

    # Four command errors, the first answered with SLVERR
    model.axi_error_injected()
    for tag in (2, 3, 4, 5):
        _push(model, config.Command(tag=tag))
    model.drain()
    read = model.apb_read(block.REG_INT_STATUS)
    expect(not read.mask >> block.INT_OCC_DONE & 1, "OCC_DONE unknown before the halt is seen")
    model.axi_error_seen(1)
    read = model.apb_read(block.REG_INT_STATUS)
    expect(read.mask >> block.INT_OCC_DONE & 1 and not read.data >> block.INT_OCC_DONE & 1,
           "OCC_DONE clear while the pointer waits at the failed slot")
    expect(model.apb_read(block.REG_RING_WR_PTR).data == 1, "pointer at the failed slot")
    model.apb_write(block.REG_CTRL, block.CTRL_AXI_ERROR_CLEAR)
    read = model.apb_read(block.REG_INT_STATUS)
    expect((read.mask & read.data) >> block.INT_OCC_DONE & 1, "OCC_DONE set after the clear")
    expect(model.apb_read(block.REG_RING_WR_PTR).data == 5, "pointer past every record")


def main():
    return run("model", sys.argv[1:])


if __name__ == "__main__":
    sys.exit(main())
