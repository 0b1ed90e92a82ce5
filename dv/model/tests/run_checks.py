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
    model.apb_write(config.REG_CLASS_BASE, 60)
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
    expect(model.apb_read(config.REG_CLASS_BASE).data == 60 and model.active.size_classes[0].payload_size == 40,
           "shadow kept apart")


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
    _expect_refused(lambda depth: block.Block(queue_depth=depth), (0, 16), "queue depth")


def _expect_refused(build, values, name):
    # Check that a block parameter outside its range raises
    for value in values:
        try:
            build(value)
        except ValueError:
            continue
        expect(False, f"{name} {value} taken")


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
    for size, code in ((1, 0), (2, 1), (4, 1), (8, 1)):
        other = cfg.copy()
        other.list_size = size
        expect(block.check_config(other, 1)[0] == code, f"list size {size} with LIST_MAX 1")
    expect(block.Block(list_max=1).list_max == 1, "LIST_MAX 1 not taken")
    _expect_refused(lambda list_max: block.Block(list_max=list_max), (0, 3), "LIST_MAX")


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
    model.apb_write(config.REG_CLASS_BASE, 60 | 3 << 8)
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


# Cross-carrier scheduling
def _hash_by_formula(cfg, cmd):
    """(set, entry, level log2, class, m, first CCE or None) of every raw candidate, in raw order,
    from TS 38.213 section 10.1 with Y by its recursion and the floor taken on exact fractions."""
    from fractions import Fraction
    from math import floor

    cs = cfg.coresets[cmd.coreset]
    n_cce = cs.num_groups * cs.duration
    rows = []
    for s in range(config.NUM_SEARCH_SPACES):
        if not cmd.search_space_mask >> s & 1:
            continue
        ss = cfg.search_spaces[s]
        entries = [(0, 0, ss.num_candidates, ss.class_mask)]
        entries += [(c, cfg.cells[c].n_ci, ss.cells[c].num_candidates, ss.cells[c].class_mask)
                    for c in range(1, config.NUM_CELLS) if ss.cells[c].configured]
        y = 0
        if not ss.common:
            y = cfg.c_rnti
            for _ in range(cmd.slot + 1):
                y = (39827, 39829, 39839)[cmd.coreset] * y % 65537
        for c, n_ci, counts, classes in entries:
            if not cmd.cell_mask >> c & 1:
                continue
            for j in range(5):
                level = 1 << j
                largest = max(entry[2][j] for entry in entries)
                for k in range(config.NUM_SIZE_CLASSES):
                    if not classes >> k & 1:
                        continue
                    for m in range(counts[j]):
                        first = None
                        if level <= n_cce and cfg.size_classes[k].payload_size + 24 <= 108 * level:
                            offset = floor(Fraction(m * n_cce, level * largest))
                            first = level * ((y + offset + n_ci) % (n_cce // level))
                        rows.append((s, c, j, k, m, first))
    return rows


def _cross_config():
    """UE-specific set 0 with entries 0, 1 (n_CI 3) and 2 (n_CI 5) on a 48-CCE CORESET."""
    cfg = config.Config(list_size=2, cell_id=300, c_rnti=0x3A5C)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=24, duration=2, bundle_size=6,
                                        scrambling_id_valid=True, scrambling_id=55)
    cfg.cells[1] = config.CellCfg(configured=True, n_ci=3)
    cfg.cells[2] = config.CellCfg(configured=True, n_ci=5)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, class_mask=0b1, rnti_mask=0b1,
                                                 num_candidates=[0, 2, 2, 1, 0])
    cfg.search_spaces[0].cells[1] = config.SsCellCfg(True, class_mask=0b10, num_candidates=[0, 2, 4, 1, 0])
    cfg.search_spaces[0].cells[2] = config.SsCellCfg(True, class_mask=0b100, num_candidates=[0, 1, 2, 0, 0])
    for k, size in enumerate((60, 60, 44)):
        cfg.size_classes[k] = config.ClassCfg(payload_size=size, rnti_mask=0b1)
    cfg.rntis[0] = config.RntiCfg(True, False, 0x3A5C)
    return cfg


@check
def cross_carrier_hashing_against_formula():
    expect([candidates.first_cce(4, m, 2, 24, 39827, 3) for m in range(2)] == [8, 20], "AL4 in 24 CCEs, n_CI 3")
    rng = np.random.default_rng(SEED + 20)
    occasions = moved = wrapped = 0
    while occasions < 200:
        cfg = scenario.random_config(rng, cells=True)
        expect(block.check_config(cfg) == (0, 0), f"random configuration refused {block.check_config(cfg)}")
        cmd = scenario.random_command(rng, cfg, occasions, cells=True)
        occasion = candidates.generate(cfg, cmd)
        if occasion.status != "OK":
            continue
        occasions += 1
        got = [(c.ss_idx, c.cell, c.al_log2, c.size_class, c.m, c.first_cce if c.kind != "INFEASIBLE" else None)
               for c in occasion.candidates]
        expect(got == _hash_by_formula(cfg, cmd), f"occasion {occasions}: candidates differ from the formula")
        for cand in occasion.candidates:
            if cand.kind != "INFEASIBLE" and cand.n_ci:
                moved += 1
                cs = cfg.coresets[cmd.coreset]
                unshifted = candidates.first_cce(cand.level, cand.m, candidates.m_max(cfg.search_spaces[cand.ss_idx],
                                                                                     cand.al_log2),
                                                 cs.num_cces, candidates.y_value(cmd.coreset, cmd.slot, cfg.c_rnti))
                wrapped += cand.first_cce < unshifted
    print(f"    200 occasions, {moved} candidates with n_CI, {wrapped} of them wrapped past the CORESET end")
    expect(moved > 200 and wrapped > 20, "too few shifted or wrapped candidates")


@check
def cross_carrier_m_max_moves_entry_zero():
    cfg = _cross_config()
    cmd = config.Command(slot=7, coreset=0, search_space_mask=1, cell_mask=0b111)
    y = candidates.y_value(0, 7, cfg.c_rnti)

    # Entry 1 has four AL4 candidates, so entry 0 hashes with M_max 4
    occasion = candidates.generate(cfg, cmd)
    own = [c.first_cce for c in occasion.candidates if c.cell == 0 and c.level == 4]
    expect(own == [4 * ((y + m * 48 // 16) % 12) for m in range(2)], f"entry 0 AL4 {own}")
    expect(own != [candidates.first_cce(4, m, 2, 48, y) for m in range(2)], "M_max did not move entry 0")

    # Leaving entry 1 out of the command keeps M_max
    for mask in (0b001, 0b101):
        narrow = candidates.generate(cfg, config.Command(slot=7, coreset=0, search_space_mask=1, cell_mask=mask))
        expect([c.first_cce for c in narrow.candidates if c.cell == 0 and c.level == 4] == own,
               f"cell mask {mask:#05b} moved entry 0")
        expect(all(mask >> c.cell & 1 for c in narrow.candidates), "an entry outside the cell mask was searched")

    # Without the entry, entry 0 hashes as in release 1.0
    cfg.search_spaces[0].cells[1].configured = False
    occasion = candidates.generate(cfg, config.Command(slot=7, coreset=0, search_space_mask=1, cell_mask=0b101))
    expect([c.first_cce for c in occasion.candidates if c.cell == 0 and c.level == 4]
           == [candidates.first_cce(4, m, 2, 48, y) for m in range(2)], "entry 0 without entry 1")


@check
def cross_carrier_order_and_raw_limit():
    cfg = _cross_config()
    cfg.search_spaces[1] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b100,
                                                 rnti_mask=0b1, num_candidates=[0, 0, 1, 0, 0])
    occasion = candidates.generate(cfg, config.Command(slot=2, coreset=0, search_space_mask=0b11, cell_mask=0b111))
    keys = [(c.ss_idx, c.cell, c.al_log2, c.size_class, c.m) for c in occasion.candidates]
    expect(keys == sorted(keys) and occasion.raw_count == 5 + 7 + 3 + 1, f"raw order {keys}")
    expect([c.n_ci for c in occasion.candidates if c.ss_idx == 0] == [0] * 5 + [3] * 7 + [5] * 3, "n_CI per entry")

    # Entries count toward the raw limit only when masked
    cfg.search_spaces[0].cells[1].num_candidates = [8, 8, 8, 8, 0]
    cfg.search_spaces[0].cells[1].class_mask = 0b111
    expect(candidates.generate(cfg, config.Command(slot=2, search_space_mask=1, cell_mask=0b111)).error == 6,
           "raw limit over the entries")
    expect(candidates.generate(cfg, config.Command(slot=2, search_space_mask=1, cell_mask=0b101)).status == "OK",
           "an unmasked entry counted toward the raw limit")


@check
def cross_carrier_cell_mask_command_error():
    cfg = _cross_config()
    cases = [
        (config.Command(search_space_mask=1, cell_mask=0), 8),
        (config.Command(search_space_mask=1, cell_mask=0b1000), 8),
        (config.Command(search_space_mask=1, cell_mask=0b1001), 8),
        (config.Command(search_space_mask=0, cell_mask=0), 5),
        (config.Command(slot=10, search_space_mask=1, cell_mask=0), 4),
        (config.Command(search_space_mask=0b10, cell_mask=0), 8),
        (config.Command(search_space_mask=0b10, cell_mask=1), 2),
        (config.Command(search_space_mask=1, cell_mask=0b110), 0),
    ]
    for cmd, code in cases:
        got = candidates.generate(cfg, cmd)
        expect(got.error == code and (got.status == "OK") == (code == 0), f"{cmd}: {got.status} {got.error}")

    # Through the block: a summary with code 8, no candidates, and the command's cell mask
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    model.drain()
    _push(model, config.Command(tag=9, search_space_mask=1, cell_mask=0b1000))
    model.drain()
    words = model.records[-1].words
    expect((words[0] >> 16) & 3 == 1 and (words[0] >> 20) & 0xF == 8 and (words[0] >> 40) & 0x7F == 0,
           f"summary {words[0]:#x}")
    expect((words[1] >> 12) & 0xF == 0b1000, "summary cell mask")


@check
def cross_carrier_duplicates_across_cells():
    cfg = _cross_config()
    cfg.coresets[0].num_groups = 8
    cfg.coresets[0].duration = 2

    # Sixteen CCEs hold one AL16 candidate, where entries 0 and 1 meet with equal payload sizes
    cfg.search_spaces[0].num_candidates = [0, 0, 0, 0, 1]
    cfg.search_spaces[0].cells[1] = config.SsCellCfg(True, class_mask=0b10, num_candidates=[0, 0, 0, 0, 1])
    cfg.search_spaces[0].cells[2] = config.SsCellCfg(True, class_mask=0b100, num_candidates=[0, 0, 0, 0, 1])
    cfg.rntis[1] = config.RntiCfg(True, False, 0x0101)
    cfg.size_classes[1].rnti_mask = 0b11
    cfg.search_spaces[0].rnti_mask = 0b11
    cmd = config.Command(tag=4, slot=3, coreset=0, search_space_mask=1, cell_mask=0b111, llr_base=20)
    occasion = candidates.generate(cfg, cmd)
    kinds = [(c.cell, c.size_class, c.kind, c.first_cce) for c in occasion.candidates]
    expect(kinds == [(0, 0, "NORMAL", 0), (1, 1, "DUPLICATE", 0), (2, 2, "NORMAL", 0)], f"candidates {kinds}")
    owner = occasion.candidates[0]
    expect(owner.cell_mask == 0b11 and owner.size_class == 0 and owner.rnti_mask == 0b11, f"owner {owner}")
    expect(occasion.candidates[1].dup_of == 0 and occasion.candidates[1].cell_mask == 0b10, "duplicate keeps its own")

    # One decode and one record carrying both cells
    rng = np.random.default_rng(SEED + 21)
    image = stimulus.noise_buffer(rng)
    payload = rng.integers(0, 2, 60)
    stimulus.place(image, cfg, cmd, owner, stimulus.candidate_soft_bits(cfg, occasion, owner, payload, 0x0101))
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    model.drain()
    model.llr_buffer = image
    _push(model, cmd)
    model.drain()
    expect([(t.raw_idx, t.outcome.result) for t in model.trials][:1] == [(0, "HIT")] and len(model.trials) == 2,
           f"trials {[(t.raw_idx, t.outcome.result) for t in model.trials]}")
    dci = [r for r in model.records if r.kind == "DCI"]
    expect(len(dci) == 1, f"{len(dci)} DCI records")
    words = dci[0].words
    expect((words[0] >> 32) & 0xF == 0 and (words[0] >> 56) & 7 == 1, "class of the owner and RNTI entry 1")
    expect((words[7] >> 16) & 0xF == 0b11 and not (words[7] >> 20) & 0x1F, f"word 7 {words[7]:#x}")
    summary = model.records[-1].words
    expect((summary[0] >> 56) & 0x7F == 1 and _summary_dispositions(model.records[-1], 3)[1] == "DUPLICATE",
           "one hit and a DUPLICATE")

    # Different payload sizes in two classes do not merge
    cfg.size_classes[1].payload_size = 61
    kinds = [c.kind for c in candidates.generate(cfg, cmd).candidates]
    expect(kinds == ["NORMAL"] * 3, f"different sizes merged {kinds}")


@check
def cross_carrier_wake_class_exception():
    cfg = config.Config(list_size=1, cell_id=12, c_rnti=0x2222)
    cfg.wake = config.WakeCfg(enable=True)
    cfg.coresets[0] = config.CoresetCfg(enable=True, num_groups=4, duration=2, bundle_size=6)
    cfg.search_spaces[0] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, wake_up=True,
                                                 class_mask=0b1, rnti_mask=0b1, num_candidates=[0, 0, 2, 1, 0])
    cfg.search_spaces[1] = config.SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b110,
                                                 rnti_mask=0b10, num_candidates=[0, 0, 2, 0, 0])
    cfg.size_classes[0] = config.ClassCfg(payload_size=24, rnti_mask=0b11, wake_position=0, dormancy_bits=2)
    cfg.size_classes[1] = config.ClassCfg(payload_size=24, rnti_mask=0b11)
    cfg.size_classes[2] = config.ClassCfg(payload_size=24, rnti_mask=0b11)
    cfg.rntis[0] = config.RntiCfg(True, True, 0x0ABC)
    cfg.rntis[1] = config.RntiCfg(True, False, 0x0DEF)
    expect(block.check_config(cfg) == (0, 0), f"configuration refused {block.check_config(cfg)}")

    def kinds(wake_occasion, enable=True):
        cfg.wake.enable = enable
        occasion = candidates.generate(cfg, config.Command(search_space_mask=0b11, wake_occasion=wake_occasion))
        return [(c.ss_idx, c.size_class, c.kind, c.dup_of, c.wake) for c in occasion.candidates]

    # In a wake-up occasion, classes 1 and 2 stay apart from the wake-up set's class 0
    expect(kinds(True) == [(0, 0, "NORMAL", None, True), (0, 0, "NORMAL", None, True),
                           (0, 0, "NORMAL", None, True), (1, 1, "NORMAL", None, False),
                           (1, 1, "NORMAL", None, False), (1, 2, "DUPLICATE", 3, False),
                           (1, 2, "DUPLICATE", 4, False)], f"wake-up occasion {kinds(True)}")

    # In a normal occasion, or with wake-up mode off, equal sizes merge across classes
    for occasion in (kinds(False), kinds(True, enable=False)):
        expect([k[2:4] for k in occasion] == [("NORMAL", None)] * 3 + [("DUPLICATE", 0), ("DUPLICATE", 1)]
               + [("DUPLICATE", 0), ("DUPLICATE", 1)], f"normal occasion {occasion}")

    # The same class merges as in release 1.0, and the merged candidate is searched normally
    cfg.search_spaces[1].class_mask = 0b1
    merged = kinds(True)
    expect([k[2:] for k in merged] == [("NORMAL", None, False)] * 2 + [("NORMAL", None, True)]
           + [("DUPLICATE", 0, False), ("DUPLICATE", 1, False)], f"same class {merged}")

    # A wake-up set's candidate that lost its wake-up status in a merge still keeps other classes out,
    # because the rule looks at each candidate's own set
    cfg.search_spaces[1].class_mask = 0b11
    merged = kinds(True)
    expect([k[2:4] for k in merged] == [("NORMAL", None)] * 3 + [("DUPLICATE", 0), ("DUPLICATE", 1)]
           + [("NORMAL", None)] * 2, f"class 1 behind a merged wake-up candidate {merged}")


def _refusal(change, dec_cores=block.DEC_CORES):
    cfg = _cross_config()
    change(cfg)
    return block.check_config(cfg, dec_cores=dec_cores)


@check
def cross_carrier_commit_refusals():
    expect(_refusal(lambda c: None) == (0, 0), "base configuration refused")
    cases = [
        ("n_CI 0 on entry 3", lambda c: c.cells.__setitem__(3, config.CellCfg(True, 0)), (16, 3)),
        ("n_CI 0 on an unconfigured entry", lambda c: c.cells.__setitem__(3, config.CellCfg(False, 0)), (0, 0)),
        ("n_CI 3 twice", lambda c: c.cells.__setitem__(3, config.CellCfg(True, 3)), (17, 3)),
        ("n_CI 5 twice, later entry", lambda c: (c.cells.__setitem__(1, config.CellCfg(True, 5)),
                                                 c.cells.__setitem__(3, config.CellCfg(True, 1))), (17, 2)),
        ("duplicate on an unconfigured entry", lambda c: c.cells.__setitem__(3, config.CellCfg(False, 3)), (0, 0)),
        ("common set with an entry", lambda c: setattr(c.search_spaces[0], "common", True), (18, 0)),
        ("disabled common set with an entry", lambda c: c.search_spaces.__setitem__(
            4, config.SearchSpaceCfg(common=True, cells=[config.SsCellCfg(), config.SsCellCfg(True, 1, [1] * 5),
                                                         config.SsCellCfg(), config.SsCellCfg()])), (0, 0)),
        ("entry on an unconfigured cell", lambda c: setattr(c.cells[2], "configured", False), (19, 0)),
        ("entry class without a payload size", lambda c: (setattr(c.search_spaces[0].cells[2], "class_mask", 0b1100),
                                                          setattr(c.size_classes[3], "rnti_mask", 1)), (20, 0)),
        ("entry class with neither payload size nor RNTI",
         lambda c: setattr(c.search_spaces[0].cells[2], "class_mask", 0b1100), (11, 0)),
        ("CIF past the payload", lambda c: (setattr(c.size_classes[2], "cif_valid", True),
                                            setattr(c.size_classes[2], "cif_position", 42)), (21, 2)),
        ("CIF at the payload end", lambda c: (setattr(c.size_classes[2], "cif_valid", True),
                                              setattr(c.size_classes[2], "cif_position", 41)), (0, 0)),
        ("CIF on an unmonitored class", lambda c: (setattr(c.size_classes[9], "cif_valid", True),
                                                   setattr(c.size_classes[9], "cif_position", 200)), (0, 0)),
        ("no cores", lambda c: setattr(c, "cores", 0), (22, 0)),
        ("three cores", lambda c: setattr(c, "cores", 3), (22, 0)),
        ("two cores", lambda c: setattr(c, "cores", 2), (0, 0)),
        ("entry count 9", lambda c: c.search_spaces[0].cells[2].num_candidates.__setitem__(4, 9), (9, 0)),
        ("unconfigured entry count 9", lambda c: (setattr(c.search_spaces[0].cells[2], "configured", False),
                                                  c.search_spaces[0].cells[2].num_candidates.__setitem__(4, 9)),
         (0, 0)),
        ("entry class with no shared RNTI", lambda c: setattr(c.size_classes[2], "rnti_mask", 0b10), (11, 0)),
        ("entry class field past the payload", lambda c: setattr(c.size_classes[2], "fields",
                                                                 [config.FieldCfg(40, 5)] + [config.FieldCfg()] * 3),
         (13, 2)),
        ("entry class of a wake-up set", lambda c: (setattr(c.search_spaces[0], "wake_up", True),
                                                    setattr(c.size_classes[1], "dormancy_bits", 6)), (14, 1)),
        ("entry class size 141", lambda c: setattr(c.size_classes[2], "payload_size", 141), (20, 0)),
        ("own class size 141", lambda c: setattr(c.size_classes[0], "payload_size", 141), (10, 0)),
        ("wake-up set with entries", lambda c: setattr(c.search_spaces[0], "wake_up", True), (23, 0)),
        ("disabled wake-up set with an entry", lambda c: c.search_spaces.__setitem__(
            4, config.SearchSpaceCfg(wake_up=True, cells=[config.SsCellCfg(), config.SsCellCfg(True, 1, [1] * 5),
                                                          config.SsCellCfg(), config.SsCellCfg()])), (0, 0)),
        ("wake-up set with entries and no cores", lambda c: (setattr(c.search_spaces[0], "wake_up", True),
                                                             setattr(c, "cores", 0)), (22, 0)),
        ("common wake-up set with entries", lambda c: (setattr(c.search_spaces[0], "wake_up", True),
                                                       setattr(c.search_spaces[0], "common", True)), (18, 0)),
    ]
    for name, change, wanted in cases:
        got = _refusal(change)
        expect(got == wanted, f"{name}: {got}, want {wanted}")
    expect(_refusal(lambda c: setattr(c, "cores", 2), dec_cores=1) == (22, 0), "two cores on a one-core build")

    # Order: the first failing check wins, 20 ahead of 21 and 22
    def several(c):
        c.search_spaces[0].cells[2].class_mask = 0b1100
        c.size_classes[3].rnti_mask = 1
        c.size_classes[0].cif_valid = True
        c.size_classes[0].cif_position = 60
        c.cores = 0
    expect(_refusal(several) == (20, 0), f"order {_refusal(several)}")

    # Through the block: CFG_ERROR and the interrupt, and the one-core build
    for dec_cores, cores, wanted in ((1, 2, 22), (1, 1, 0), (2, 2, 0)):
        model = block.Block(dec_cores=dec_cores)
        cfg = _cross_config()
        cfg.cores = cores
        _program(model, cfg)
        model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
        expect(model.apb_read(block.REG_CFG_ERROR).data == wanted, f"{dec_cores} cores built, {cores} asked")
        expect(model.apb_read(block.REG_STATUS).data & 1 == int(not wanted), "pending flag")
    model = block.Block()
    cfg = _cross_config()
    cfg.cells[3] = config.CellCfg(True, 5)
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    expect(model.apb_read(block.REG_CFG_ERROR).data == 17 | 3 << 8, "CFG_ERROR code 17, index 3")


@check
def cross_carrier_cif_and_mismatch():
    rng = np.random.default_rng(SEED + 22)
    cfg = _cross_config()
    cfg.size_classes[1].cif_valid = True
    cfg.size_classes[1].cif_position = 10
    cfg.size_classes[2].cif_valid = True
    cfg.size_classes[2].cif_position = 41
    cfg.size_classes[2].payload_size = 44
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    model.drain()
    cmd = config.Command(tag=5, slot=4, coreset=0, search_space_mask=1, cell_mask=0b111, llr_base=7)
    occasion = candidates.generate(cfg, cmd)

    # One DCI per entry on CCEs that no other sent DCI uses
    sends = {}
    used = set()
    image = stimulus.noise_buffer(rng)
    cif_values = {0: None, 1: 3, 2: 6}
    for cand in occasion.decodes():
        cces = set(range(cand.first_cce, cand.first_cce + cand.level))
        if cand.cell in sends or cces & used:
            continue
        used |= cces
        payload = rng.integers(0, 2, cfg.size_classes[cand.size_class].payload_size)
        cif = cif_values[cand.cell]
        if cif is not None:
            position = cfg.size_classes[cand.size_class].cif_position
            payload[position:position + 3] = [cif >> 2 & 1, cif >> 1 & 1, cif & 1]
        stimulus.place(image, cfg, cmd, cand, stimulus.candidate_soft_bits(cfg, occasion, cand, payload, 0x3A5C))
        sends[cand.cell] = cand.raw_idx
    expect(len(sends) == 3, f"DCIs placed for entries {sorted(sends)}")
    model.llr_buffer = image
    _push(model, cmd)
    model.drain()

    words = {(r.words[0] >> 16) & 0x7F: r.words[7] for r in model.records if r.kind == "DCI"}
    expect(set(sends.values()) <= set(words), f"records {sorted(words)}, sent {sorted(sends.values())}")
    expected = {0: (0b001, 0, 0, 0), 1: (0b010, 1, 3, 0), 2: (0b100, 1, 6, 1)}
    for cell, raw_idx in sends.items():
        word = words[raw_idx]
        got = ((word >> 16) & 0xF, (word >> 20) & 1, (word >> 21) & 7, (word >> 24) & 1)
        expect(got == expected[cell], f"entry {cell}: word 7 fields {got}, want {expected[cell]}")
    summary = model.records[-1].words
    expect((summary[1] >> 12) & 0xF == 0b111, "summary cell mask")

    # A CIF matches any entry of a merged candidate, the scheduling cell's n_CI 0 included
    for cell_mask, cif, wanted in ((0b011, 3, False), (0b011, 0, False), (0b011, 5, True), (0b110, 5, False),
                                   (0b110, 0, True)):
        expect(block.cif_mismatch(cfg, cell_mask, cif) == wanted, f"mismatch of {cif} in {cell_mask:#05b}")


@check
def cross_carrier_record_fields_above_release_one():
    cfg = _cross_config()
    cfg.search_spaces[0].cells[1].class_mask = 1 << 13
    cfg.size_classes[13] = config.ClassCfg(payload_size=60, rnti_mask=0b1)
    cfg.search_spaces[0].cells[1].num_candidates = [0, 0, 0, 8, 0]
    cmd = config.Command(tag=6, slot=9, coreset=0, search_space_mask=1, cell_mask=0b010, llr_base=3)
    occasion = candidates.generate(cfg, cmd)
    target = [c for c in occasion.decodes() if c.m == 6][0]
    rng = np.random.default_rng(SEED + 23)
    image = stimulus.noise_buffer(rng)
    payload = rng.integers(0, 2, 60)
    stimulus.place(image, cfg, cmd, target, stimulus.candidate_soft_bits(cfg, occasion, target, payload, 0x3A5C))
    model = block.Block()
    _program(model, cfg)
    model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
    model.drain()
    model.llr_buffer = image
    _push(model, cmd)
    model.drain()
    dci = [r.words for r in model.records if r.kind == "DCI" and (r.words[0] >> 16) & 0x7F == target.raw_idx]
    expect(len(dci) == 1, "DCI on class 13 not found")
    expect((dci[0][0] >> 32) & 0xF == 13 and (dci[0][0] >> 36) & 7 == 6 and (dci[0][0] >> 28) & 7 == 3,
           f"word 0 {dci[0][0]:#x}")
    expect((dci[0][7] >> 16) & 0xF == 0b010, "cell mask of entry 1 alone")


@check
def cross_carrier_register_round_trip():
    rng = np.random.default_rng(SEED + 24)
    for _ in range(20):
        cfg = scenario.random_config(rng, wake=bool(rng.random() < 0.5), cells=True)
        expect(config.Config.from_registers(cfg.to_registers()) == cfg, "configuration round trip")
        cmd = scenario.random_command(rng, cfg, int(rng.integers(0, 256)), cells=True)
        expect(config.Command.from_registers(*cmd.to_registers()) == cmd, "command round trip")
        model = block.Block()
        _program(model, cfg)
        expect(model.shadow_config() == cfg, "shadow read back through the block")
    for change in (lambda c: c.cells.__setitem__(0, config.CellCfg(True, 2)),
                   lambda c: setattr(c.search_spaces[3].cells[0], "configured", True)):
        cfg = config.Config()
        change(cfg)
        try:
            cfg.to_registers()
        except ValueError:
            continue
        expect(False, "entry 0 of a cell table written to no register")
    expect(config.Config().cores == 1 and config.Command().cell_mask == 1, "release 1.0 defaults")
    model = block.Block()
    expect(model.active.cores == 0 and model.apb_read(0x100).data == 0, "reset configuration")


@check
def cross_carrier_random_occasions():
    rng = np.random.default_rng(SEED + 25)
    sent_total = merged_total = 0
    for trial in range(10):
        cfg = scenario.random_config(rng, cells=True)
        model = block.Block()
        _program(model, cfg)
        model.apb_write(block.REG_CTRL, block.CTRL_COMMIT)
        expect(model.cfg_error == (0, 0), f"trial {trial}: commit refused {model.cfg_error}")
        model.drain()
        for k in range(3):
            cmd = scenario.random_command(rng, cfg, 16 * trial + k, cells=True)
            occasion = candidates.generate(cfg, cmd)
            image = stimulus.noise_buffer(rng)
            sent = []
            used = set()
            for cand in occasion.decodes() if occasion.status == "OK" else []:
                merged_total += cand.cell_mask != 1 << cand.cell
                cces = set(range(cand.first_cce, cand.first_cce + cand.level))
                if cces & used or rng.random() < 0.5:
                    continue
                used |= cces
                entry = int(rng.choice([r for r in range(8) if cand.rnti_mask >> r & 1]))
                payload = scenario.random_payload(rng, cfg, cand)
                stimulus.place(image, cfg, cmd, cand,
                               stimulus.candidate_soft_bits(cfg, occasion, cand, payload, cfg.rntis[entry].value))
                sent.append((cand, payload))
            model.llr_buffer = image
            _push(model, cmd)
            model.drain()
            records = {(r.words[0] >> 16) & 0x7F: r.words for r in model.records
                       if r.kind == "DCI" and r.tag == cmd.tag}
            summary = model.records[-1].words
            expect((summary[1] >> 12) & 0xF == cmd.cell_mask, "summary cell mask")
            for cand, payload in sent:
                sent_total += 1
                words = records.get(cand.raw_idx)
                expect(words is not None, f"trial {trial}: DCI on raw {cand.raw_idx} not found")
                cls = cfg.size_classes[cand.size_class]
                cif = 0
                if cls.cif_valid:
                    cif = int("".join(str(int(b)) for b in payload[cls.cif_position:cls.cif_position + 3]), 2)
                n_cis = {0 if c == 0 else cfg.cells[c].n_ci for c in range(4) if cand.cell_mask >> c & 1}
                wanted = (cand.cell_mask | int(cls.cif_valid) << 4 | cif << 5
                          | int(cls.cif_valid and cif not in n_cis) << 8)
                expect((words[7] >> 16) & 0x1FF == wanted, f"word 7 {words[7]:#x}, want fields {wanted:#x}")
                expect((words[0] >> 32) & 0xF == cand.size_class and (words[0] >> 36) & 7 == cand.m,
                       "class and m")
    print(f"    {sent_total} DCIs sent and found, {merged_total} decodes standing for several entries")
    expect(sent_total >= 30 and merged_total > 0, "too few DCIs or no merged entries")


def main():
    return run("model", sys.argv[1:])


if __name__ == "__main__":
    sys.exit(main())
