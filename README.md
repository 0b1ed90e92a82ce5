# Plaster-WUS

Plaster-WUS is a 5G NR PDCCH blind-decode subsystem for a handset or RedCap
modem. For every monitoring occasion that software queues, it enumerates the
candidates of the monitored search space sets, reads their soft bits from the
demodulator's LLR buffer, descrambles and rate-recovers them, decodes them with
a CRC-aided fast simplified successive-cancellation list decoder, and writes
each DCI found, and one summary per occasion, into a ring in system memory. A
DCI format 2_6 wake-up mode searches the wake-up candidates in the order that
earlier occasions predict and gives the power controller its wake-up and SCell
dormancy decision.

```
 APB ──► regs ──cfg, commands──► cand_gen ──candidate list──► skip_ctrl ──trials──► llr_fetch ◄──► LLR buffer
          ▲ irq                                                ▲   │                  │ 16 LLRs per beat
          │                                           outcomes │   │ items            ▼
          │                                                    │   │              descramble
          │                                                    │   │                  ▼
          │                                                    │   │              rate_recover ── trial contexts
          │                                                    │   ▼                                  │
          └── status ◄── report_wr ◄── records ── dci_extract ◄┘  list_dec ⇄ pm_sort, crc_check ◄────┘
                           │ AXI4 write master      │ power sideband
                           └ decoder clock enable
```

## Features

- APB4 configuration with shadow registers that take effect at an occasion
  boundary through a commit marker in the occasion queue (eight entries).
- Up to three CORESETs (interleaved or not, every bundle size, durations 1 to
  3), ten search space sets, four DCI size classes (payloads of 12 to 140
  bits), eight RNTIs, subcarrier spacing 15 to 120 kHz.
- Search-space hashing per TS 38.213 section 10.1 with reciprocal tables and a
  constant power table, duplicate merging across search spaces, up to 96
  candidates and 64 decodes per occasion.
- CCE-to-REG demapping in transmit order, descrambling with a one-cycle jump
  over the Gold sequence warm-up, polar rate recovery (repetition, puncturing,
  shortening) and code construction in hardware.
- Fast-SSCL list decoder with Rate-0, Rate-1, repetition and SPC nodes, list
  size 1, 2, 4 or 8 at run time, N up to 512, distributed CRC with sticky fail
  flags and early stop.
- DCI records and occasion summaries as 64-byte AXI4 bursts into a ring, with
  replay after a write error; wake-up decisions through a four-entry queue to
  the power controller.

The interface, registers and record formats are in `doc/interface.rst`, the
decoder algorithm and its schedule in `doc/decoder.rst`, the reference model
in `doc/model.rst`, the test plan in `doc/verification.rst`, the proofs in
`doc/formal.rst`, the statistical measurements in `doc/statistics.rst`, the
unit synthesis results in `doc/synthesis.rst` and the design review in
`doc/design_review.rst`. The register header for software is `sw/plw_regs.h`.

## LLR buffer size

The LLR buffer holds one occasion of the largest CORESET that a 100 MHz carrier
allows. At 30 kHz subcarrier spacing a 100 MHz carrier has 273 PRBs. A CORESET
is configured in groups of six PRBs, so it spans at most 45 groups, or 270
PRBs, and at most three symbols. Each PRB carries 12 resource elements per
symbol, of which three hold the PDCCH DM-RS, so nine carry QPSK data, which is
18 LLRs per PRB and symbol. One symbol row of 270 PRBs is 4,860 LLRs, which
take 304 beats of 16 LLRs (270 + ⌈270 / 8⌉), and three rows take 912 beats.
The buffer is therefore 1,024 beats of 128 bits, with a 10-bit beat address.

## Build and test

The reference model takes its CRC, polar encoding, repetition rate matching,
scrambling sequence and tables from py3gpp 0.6.0. That version has no DCI,
PDCCH or list-decoding functions and implements only the repetition case of
polar rate matching, so the model implements search-space hashing, CCE-to-REG
mapping, puncturing, shortening, the pre-frozen set and the fixed-point
decoder from the TS sections (`doc/model.rst`).

The tools come with the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, and Python 3.11. Python packages are pinned in
`dv/requirements.txt` (NumPy, SciPy, py3gpp 0.6.0) and installed into
`build/venv` by `make venv`.

| Command | What it does |
|---|---|
| `make lint test elab` | the CI checks: Verilator `-Wall` and slang lint, unit and top-level tests, Yosys elaboration checks |
| `make mutants` | one-line RTL faults of the units whose own tests pass, each against its test |
| `make formal` | SymbiYosys proofs (outside CI) |
| `make stats` | statistical measurements with the reference model (outside CI) |
| `make synth` | unit-level synthesis and timing on ASAP7 (outside CI) |
| `.ci/run` | installs the Python packages and runs all of the above |

The test command is `make lint test elab`; `.ci/run` runs it with `-j4` and
then `make mutants`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 32 worst-case decodes (A = 140, AL16, L = 8), from the push to the 32nd OKAY response | at most 46,080 cycles | 32,999 cycles | `make test-top-throughput` |
| Worst trial in the decoder (A = 140, AL16, N = 512), context hand-over to outcome | at most 1,250 cycles | 712 (L = 1), 777 (L = 2), 896 (L = 4), 1,020 (L = 8) | `make test-list_dec` |
| Candidate list of a 64-candidate occasion, pop to first candidate | at most 400 cycles | 90 cycles | `make test-cand_gen` |
| Rate recovery of an AL16, N = 512 trial, first beat to context valid | within the 600-cycle front budget | 143 cycles | `make test-rate_recover` |
| Decodes per wake-up occasion, steady pattern | at most 1.3 | 1.125 (27 in 24 occasions) | `make test-top-wake_steady` |
| Fixed point against a floating-point list decoder at 1% BLER, A = 12 and 140, L = 1 to 8 | within 0.25 dB | every point estimate within 0.25 dB, not shown at 95% confidence | `make stats` |
| False detection with 8 of the 24 CRC bits checked, L = 2 and 8 | about L × 2^-8 per candidate | consistent with the law | `make test-stats` |
| False detection with the full CRC, L = 8, one RNTI | at most L × 2^-24 per candidate | not shown (0 in 10,000 decodes) | `make stats` |

The decoder figures are bit-exact against the reference model at every list
size. The statistical figures and their confidence bounds are in
`doc/statistics.rst`.

## Known issues

| Item | Reason |
|---|---|
| BLER gap not shown at 95% confidence | the point estimates are within 0.25 dB, but showing the bound needs about six times the trials of the last `make stats` run (about 3.5 hours) |
| Full-CRC false-detection bound not shown | it needs about 6.3 million noise-only decodes at L = 8; only 10,000 were run |
| Wake-up miss rate against full search not measured statistically | the top-level steady pattern is noiseless, so every window is decided by a hit in both modes |
| CI takes longer than the ten-minute aim | `.ci/run` took 22 minutes on 8 cores: `make elab` takes about eleven minutes, mostly in Yosys on the decoder's unrolled partial-sum logic, and the top-level mutants rebuild the testbench |
| No coverage target and no gate-level simulation | `make coverage`, the synthesized-netlist test in Icarus and `make pnr` are not built yet |
| RAM wrappers are behavioural | `plw_ram_1p` and `plw_ram_1r1w` have no ASAP7 macro mapping yet, so the full design cannot go through the flow |
| N = 32 and 64 never occur through the ports | with K of at least 36 and E = 108 × AL, the mother code is 128 or more; those paths are checked only in the rate-recovery unit's N-selection sweep and the decoder's direct N = 64 trial |
| `make formal` fails on one task | the sorter proof at L = 8, beyond the L = 2 and 4 that the plan asks for, was still undecided after 28 minutes; the other 39 properties pass (`doc/formal.rst`) |
| Decode length proved only as a stop bound | a whole decode needs several hundred cycles on the full datapath, beyond what the engines reached; the proof covers the end of a decode within 16 cycles of an abort or early stop, bounded at 24 cycles |
| `make synth` fails for two units | `plw_rate_recover` and `plw_list_dec` do not finish Yosys synthesis within 30 minutes, so they have no timing figures; the nine other units meet 2.713 ns before placement (`doc/synthesis.rst`) |
| Ten mutants survive | M01, M05, M16, M18, M21, M22, M26, M28, M29 and M30 of `dv/mutants/mutants.tsv` survive their tests and are not yet shown equivalent; the reasons are in `dv/mutants/known_survivors.txt` |
