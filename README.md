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
decoder algorithm in `doc/decoder.rst`, the reference model in
`doc/model.rst`, the test plan in `doc/verification.rst` and the design review
in `doc/design_review.rst`.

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

The tools come with the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, and Python 3.11. Python packages are pinned in
`dv/requirements.txt` (NumPy, SciPy, py3gpp 0.6.0) and installed into
`build/venv` by `make venv`.

| Command | What it does |
|---|---|
| `make lint test elab` | the CI checks: Verilator `-Wall` and slang lint, unit and top-level tests, Yosys elaboration checks |
| `make mutants` | one-line RTL faults of the units whose own tests pass, each against its test |
| `.ci/run` | installs the Python packages and runs all of the above |

The test command is `make lint test elab`.

## Measured results

Results are filled in by the make target named with each figure.

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

| Item | Reason |
|---|---|
