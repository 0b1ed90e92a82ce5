# Plaster-WUS

Plaster-WUS is a 5G NR PDCCH blind-decode subsystem for a handset or RedCap
modem. For each monitoring occasion that you queue from software, it
enumerates the candidates of the monitored search space sets, reads their soft
bits from the demodulator's LLR buffer, descrambles and rate-recovers them,
decodes them with a CRC-aided fast simplified successive-cancellation list
decoder, and writes each DCI found, and one summary per occasion, into a ring
in system memory. A DCI format 2_6 wake-up mode searches the wake-up
candidates in the order that earlier occasions predict and gives the power
controller its wake-up and SCell dormancy decision.

```
 APB ──► regs ──cfg, commands──► cand_gen ──candidates──► skip_ctrl ──trials──► llr_fetch ◄──► LLR buffer
          ▲ irq                                            │      ▲              │ 16 LLRs per beat
          │                                          items │      │ outcomes     ▼
          │                                                │      │ in order  descramble
          │                                                │      │              ▼
          │                                                │      │         rate_recover (four trial contexts)
          │                                                │      │              │
          │                                                │   dec_dispatch ◄────┘
          │                                                │      ⇅ ⇅
          │                                                │   dec_core 0, dec_core 1
          │                                                │   (list_dec ⇄ pm_sort, crc_check)
          │                                                ▼
          └── status ◄── report_wr ◄── records ── dci_extract ──► power sideband
                           │ AXI4 write master
                           └ clock enable of each decoder core
```

This revision of Plaster-WUS adds a second decoder core and cross-carrier
scheduling to release 1.0, which was stated for the block with one decoder
core. It is not stated as a release yet, because four units that the second
core changed (`plw_cand_gen`, `plw_rate_recover`, `plw_regs` and
`plw_skip_ctrl`) have no routed layout at the current RTL, and no top-level
case has run on the two-core netlist (`make gl-top GL_LIST_MAX=2`). Every unit
runs at the top level, and every feature in the table below is exercised by
the top-level cases named beside it, all of which run in `make test`. The
results table gives each target beside its figure and the make target that
measured it. Every synthesis and layout figure of the current RTL is timed at
368.64 MHz (2,712.67 ps). The targets that are missed stay in the known issues
with their best figures. These are the full-CRC false-detection bound at
L = 8, the unit layouts of the skip controller, the register block and the
candidate generator, each of which ran out of the machine's memory in its
first attempt, the layouts still timed only at 2,713 ps, and the CI run time
on two cores. The decoder core is laid out whole at one list path and meets
every check there. No known issue is a data corruption, a hang or a missing
feature of the RTL.

## Features

The table gives each feature of the *Plaster-WUS interface specification*
with the top-level cases (`dv/tests/cases`) that exercise it. You run a case
with `make test-top-NAME`.

| Feature | Top-level cases |
|---|---|
| APB4 configuration into shadow registers, with byte strobes, `PSLVERR` on unmapped and read-only addresses, and the status, interrupt and counter registers | `registers`, `interrupt_events`, `epoch_wrap` |
| Commit of the shadow configuration through a marker in the occasion queue, so that it takes effect between the commands pushed before and after it, also while an occasion decodes | `commit_order`, `list_sizes`, `wake_modes` |
| Commit checks, each refusal with its code (1 to 23) and entry index, and a second commit refused while one is pending | `registers`, `config_checks`, `config_checks_cells`, `commit_order`, `list_max` |
| Occasion queue of `OCC_QUEUE_DEPTH` entries (parameter of `plw_top`, default 8), a push to a full queue refused, and flush | `commit_order`, `flush`, `flush_pop`, `cover_queue`, `wake_stall_overflow` |
| Command checks (codes 1 to 8), and one summary record for every accepted command | `command_checks`, `command_checks_cells`, `limits` |
| Up to three CORESETs, interleaved or not, with every allowed bundle and interleaver size and durations 1 to 3 | `e2e_list1`, `cover_dispositions`, `config_checks` |
| Ten search space sets, sixteen DCI size classes of 12 to 140 bits and eight RNTI entries | `limits` (ten sets), `size_classes_many` (eleven classes in one occasion), `cover_payloads` (every payload size), `randomized` (hits on all eight RNTI entries in the CI seeds) |
| Subcarrier spacing of 15 to 120 kHz, with the slot range of each numerology | `cover_payloads`, `e2e_list1`, `traffic` and `throughput` (numerologies 0 to 3), `limits` (slot range) |
| Search-space hashing of TS 38.213 section 10.1 with reciprocal tables and a constant power table in place of a divider, and the wrap at the CORESET end | `e2e_list1`, `crnti_zero`, `cell_wrap` |
| Duplicate merging on first CCE, aggregation level, payload size and scrambling across sets, scheduled cells and size classes within one command, and infeasible candidates | `e2e_list1`, `limits`, `cell_duplicates`, `cell_merge_all`, `cell_scrambling`, `dup_wake_order`, `dup_commands` (no merging across commands) |
| Up to 96 candidates and 64 decodes per command | `largest_occasion`, `limits` |
| Cross-carrier scheduling: a table of four scheduled cells, counts and classes of each UE-specific set per cell, a cell mask in each command, and the n_CI term and M_s,max of TS 38.213 section 10.1 | `cell_wrap`, `cell_mmax`, `cell_left_out`, `cell_unconfigured`, `cores_commit` |
| One decode for a PDCCH that stands for several cells, with every cell bit in its record | `cell_duplicates`, `cell_merge_all` |
| Carrier indicator in the record, with a flag when it names no cell of the mask | `cell_cif`, `cell_cif_merged`, `cell_cif_positions`, `cell_merge_all` |
| An occasion split into commands with disjoint cell masks over one LLR region | `cell_split`, `dup_commands` |
| CCE-to-REG demapping in transmit order, LLR fetch, and a buffer release for every command | `e2e_list1`, `traffic`, `cell_split`, and every case through its release tags |
| Descrambling with a one-cycle jump over the Gold sequence warm-up, with the cell ID or the scrambling ID of the CORESET, common and UE-specific | `common_scrambling`, `e2e_list1` |
| Polar rate recovery (repetition, puncturing, shortening) and code construction in hardware | `cover_payloads` (puncturing and shortening), `shortened_noisy`, `throughput` (repetition) |
| Fast-SSCL list decoder with Rate-0, Rate-1, repetition and SPC nodes, list size 1, 2, 4 or 8 at run time, N up to 512 | `e2e_list1`, `list_sizes`, `cover_dispositions` |
| Distributed CRC with sticky fail flags and early stop, the final CRC with RNTI unmasking, and the lowest list index winning when several paths pass | `cover_dispositions`, `two_paths` |
| Largest list size set by `LIST_MAX` of `plw_top` (1, 2, 4 or 8, default 8), with larger list sizes refused at commit | `list_max` (`make test-top-list_max`, `make test-top-list1-list_max`), `e2e_list1` (`make test-top-list1-e2e_list1`) |
| Two decoder cores (`DEC_CORES` of `plw_top`, 1 or 2, default 2) fed from a pool of four trial contexts, with their outcomes merged back into issue order, and `GLOBAL.CORES` setting the cores of an epoch | `cores_order`, `cores_commit`, `cores_limit`, `cores_switch`, `throughput_cores`, `throughput_mix`, and every case again at one core |
| Abort, backpressure, reset and wake-up tries with both cores busy | `cores_abort`, `cores_backup`, `cores_reset`, `cores_wake` |
| DCI field extraction, four fields per size class | `e2e_list1`, `size_classes_many` |
| Format 2_6 wake-up mode: a history of four wake hits that orders the tries, a try budget after a window decided by a hit, the rest of a decided window skipped, and the default decision for a window that ends undecided | `wake_modes`, `wake_order`, `wake_window`, `wake_steady`, `cover_dispositions` |
| Wake-up history cleared by a commit that changes the wake-up configuration | `wake_history`, `wake_commit`, `epoch_wrap` |
| Wake-up decisions with the SCell dormancy bits to the power controller through a queue of four, which holds tries and defaults while it is full | `wake_stall`, `wake_queue_full`, `wake_stall_overflow`, `cores_backup` |
| DCI records and occasion summaries as 64-byte AXI4 bursts into a ring, which advances on OKAY responses and waits while it is full | `traffic`, `ring_wrap`, `ring_offset`, `interrupt_events` |
| Writer halted by a write error and the failed records written again after `AXI_ERROR_CLEAR` | `axi_errors`, `traffic`, `ring_wrap` |
| Abort by tag of a command in its list, its decodes or its 2_6 tries, also where two commands share the tag | `abort`, `abort_shared`, `abort_twice`, `abort_twice_made`, `abort_flushed`, `abort_meet`, `abort_window`, `abort_window_discard`, `abort_window_late`, `abort_window_behind`, `abort_window_reuse`, `ctrl_bits` |
| Reset in mid-traffic, and an APB access in the first cycle after it | `traffic`, `reset_access`, `cores_reset` |
| A gated clock for each decoder core, with `CLK_CTRL.HOLDOFF`, `CLK_CTRL.FORCE_CLOCK` and `test_enable_i` | `clock_gating`, `clock_scan`, and every case through the gate checker |
| The integrator's parameters `LLR_READ_LATENCY`, `AXI_MAX_OUTSTANDING`, `AXI_ID`, `OCC_QUEUE_DEPTH` and `DEC_CORES` | fourteen cases on the parameter build (`make test-top-params-NAME`) |
| Elaboration stopped at an illegal `DEC_CORES`, `LIST_MAX`, `OCC_QUEUE_DEPTH` or `MAX_CANDIDATES`, or at a port width that differs from the package | `make test-params-refused` (slang at 28 values, Verilator lint at 6) |
| All of the above drawn together on fixed seeds | `randomized` (`make test-top-random`) |

Every case runs with two cores in use (`make test-top-NAME`) and again with
`GLOBAL.CORES` = 1 on the same build (`make test-top-core1-NAME`), against
the same expected outputs. `throughput_cores`, `throughput_mix`,
`cores_commit`, `cores_limit` and `cores_switch` set the core count
themselves and run once. The parameter
build sets `LLR_READ_LATENCY` to 3, `AXI_MAX_OUTSTANDING` to 2, `AXI_ID` to
5, `OCC_QUEUE_DEPTH` to 4 and `DEC_CORES` to 1, and five of its fourteen
cases fill, flush or overflow the queue at that depth. A checker holds the
clock gate of each core to the rule of the specification in every cycle of
every case.

RAMs over 4,096 bits sit behind the one-read, one-write wrapper
`plw_ram_1r1w`, which synthesis maps onto ASAP7 fakeregfile macros (ten in
the `make synth-top` netlist of the two-core design) and simulation runs on
the models in `rtl/macros`. The clock gate of each core is the library's
integrated clock-gate cell in synthesis and a latch-and-AND model in
simulation. It is also held open while the internal reset is asserted. This
is the one use of the reset as logic that `make elab` allows.

## Documents

| Document | Contents | File |
|---|---|---|
| *Plaster-WUS interface specification* | ports, registers, record formats and the behaviour seen at them | `doc/interface.rst` |
| *Plaster-WUS decoder algorithm* | decoder arithmetic, schedule and microarchitecture | `doc/decoder.rst` |
| *Plaster-WUS reference model* | the transaction-level model and its sources | `doc/model.rst` |
| *Plaster-WUS verification* | testbenches, test cases, coverage and CI | `doc/verification.rst` |
| *Plaster-WUS formal proofs* | the SymbiYosys proofs | `doc/formal.rst` |
| *Plaster-WUS mutants* | the mutant table and its results | `doc/mutants.rst` |
| *Plaster-WUS decoder statistics* | error rates, false detections and wake-up statistics | `doc/statistics.rst` |
| *Plaster-WUS synthesis* | synthesis and layout results | `doc/synthesis.rst` |
| *Design review* | faults found in the plan and their fixes | `doc/design_review.rst` |

The register header for your software is `sw/plw_regs.h`. `make test-model`
compiles it and compares it with the model's register map.

## LLR buffer size

The LLR buffer holds one occasion of the largest CORESET that a 100 MHz carrier
allows. At 30 kHz subcarrier spacing a 100 MHz carrier has 273 PRBs. A CORESET
is configured in groups of six PRBs. It therefore spans at most 45 groups, or
270 PRBs, and at most three symbols. Each PRB carries 12 resource elements per
symbol. Three of them hold the PDCCH DM-RS and nine carry QPSK data, which
gives 18 LLRs per PRB and symbol. One symbol row of 270 PRBs is 4,860 LLRs.
These take 304 beats of 16 LLRs (270 + ⌈270 / 8⌉), and three rows take 912
beats. The buffer is therefore 1,024 beats of 128 bits, with a 10-bit beat
address.

## Build and test

The reference model takes its CRC, polar encoding, repetition rate matching,
scrambling sequence and tables from py3gpp 0.6.0. That version has no DCI,
PDCCH or list-decoding functions, and of polar rate matching it implements
only the repetition case. The model therefore implements search-space
hashing, CCE-to-REG mapping, puncturing, shortening, the pre-frozen set and
the fixed-point decoder from the TS sections (*Plaster-WUS reference model*,
Sources of each function).
`make test-model-polar` compares its N selection, puncturing, shortening and
pre-frozen set with a second implementation written from TS 38.212. The
statistical runs use a C copy of the model's decoders, built with the system
C compiler and checked bit for bit against the model in CI.

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus
Verilog, OpenSTA, the OpenROAD flow on ASAP7 and Python 3.11. Python packages
are pinned in `dv/requirements.txt` (NumPy, SciPy, py3gpp 0.6.0), and
`make venv` installs them into `build/venv`. `.ci/run` installs gcc, make,
coreutils, ccache and python3-venv with apt where they are missing.

| Command | What it does |
|---|---|
| `make lint test elab` | Verilator `-Wall` and slang lint, unit and top-level tests (directed, random on fixed seeds), the refusal of illegal parameter values at elaboration, Yosys elaboration checks (latches, loops, drivers, and the reset reaching only asynchronous reset pins) |
| `make coverage` | merges the line, branch and cover-point coverage that `make test` records and checks it |
| `make formal` | SymbiYosys proofs of the occasion queue, sorter, dispositions, decoder stop bound, decoder schedule length, decoder instruction costs, and the dispatch and merge of the decoder cores |
| `make mutants` | 43 one-line RTL faults, each on a copy of the tree against its test or an equivalence proof |
| `make regress SEEDS=N` | N more seeds of the random top-level test (outside CI) |
| `make stats` | BLER, false-detection and wake-up statistics with the compiled model decoders (outside CI) |
| `make synth` | whole-design synthesis through the stock flow and unit synthesis, timed at the slow corner (outside CI) |
| `make pnr [UNIT=name]` | layout of each unit with the stock OpenROAD flow, timed at both corners, and its summary (outside CI) |
| `make gl` | gate-level simulation of the `make synth-top` netlist with the ASAP7 cell models: the cycle models of the sequential cells against the library's models (`gl-cells`), reset from X in Icarus (`gl-reset`) and one top-level case in Verilator (`gl-top`) (outside CI) |
| `.ci/run` | installs what is missing and runs lint, test, elab, coverage, formal and the mutants |

You run the tests with `make lint test elab`. `.ci/run` runs that command
with one make job per core, then `make coverage`, `make formal` and
`make mutants` with one proof or mutant per core, and prints each stage's
wall-clock and processor time. The CI figures are in the results table below
and in *Plaster-WUS verification*, section Continuous integration.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 64 worst trials (A = 140, AL16, L = 8) with two cores, from the push of the first command (before its pop) to the last OKAY response | at most 46,080 cycles | 34,664 cycles | `make test-top-throughput_cores` |
| 64 trials alternating the worst trial with an A = 12, AL2 trial at L = 8, two cores against one on the same build | at most 55 % | 51.0 % (23,640 against 46,340 cycles) | `make test-top-throughput_mix` |
| Front: worst trials delivered to the context pool, interval between two contexts filled while the front does not wait for a free context | at most 534 cycles | 114 cycles at most, 97.8 on average over 32 intervals | `make test-top-throughput_cores` |
| 32 worst-case decodes (A = 140, AL16, L = 8) with one core, from the push to the 32nd OKAY response | at most 46,080 cycles | 34,550 cycles with `GLOBAL.CORES` = 1 (34,551 on the one-core parameter build, 34,536 in release 1.0), and 17,544 cycles with two cores | `make test-top-core1-throughput`, `make test-top-params-throughput`, `make test-top-throughput` |
| Worst trial in one decoder core at the top level | at most 1,250 cycles | 1,068 cycles over 64 worst trials | `make test-top-throughput_cores` |
| Worst trial in the decoder over every legal code (589 codes: A = 12 to 140 at every aggregation level where K ≤ E, N = 128 to 512), context hand-over to outcome, CRC holds included | at most 1,250 cycles at L = 8 | 1,068 cycles at L = 8 (A = 140 at AL8 or AL16, N = 512), which is the model bound of 1,053 plus 15 CRC holds. 760, 825 and 944 cycles at L = 1, 2 and 4 for the same code. 760, 825, 947 and 1,073 cycles with the testbench's two-entry CRC queue | `make test-list_dec-codes` |
| Candidate list of a command of 64 decodes, from the pop to the whole list and to the occasion information after the last candidate | at most 400 cycles | 107 and 172 cycles with 64 candidates, 139 and 236 cycles with 96 candidates of one cell and with 96 of four scheduled cells | `make test-cand_gen` |
| LLR fetch of the worst AL16 candidate, trial to last beat | within the 600-cycle front budget | 126 read beats, 176 cycles | `make test-llr_fetch` |
| Rate recovery of an AL16, N = 512 trial, first beat to context valid | within the 600-cycle front budget | 144 cycles. Worst trials back to back reach the pool every 109 cycles at most (target 534) | `make test-rate_recover` |
| Decodes per wake-up occasion, steady pattern | at most 1.3 | 1.125 (27 in 24 occasions) | `make test-top-wake_steady` |
| Fixed point against a floating-point list decoder at 1% BLER, A = 12 and 140, L = 1, 2, 4, 8, at AL1 and AL2 and at AL16 (repetition) | within 0.25 dB | +0.03 to +0.06 dB at AL1 and AL2, every 95% interval within +0.021 to +0.075 dB. +0.04 to +0.07 dB at AL16, every 95% interval within +0.030 to +0.079 dB | `make stats` |
| False detection with the full CRC, L = 8, one RNTI | at most 8 × 2^-24 (4.77e-7) per candidate | 114 in a run of 2.4 × 10^8 decodes at A = 12 that was fixed before it started (seed 2), or 4.75e-7 with a 95% upper bound of 5.55e-7, so the bound is not shown. An earlier run (seed 1) gave 15 in 40 million at A = 12 and 3 in 7.7 million at A = 140. | `make stats` |
| False detection, L = 1, 2, 4 and L = 8 with 2 and 8 RNTIs | at most L × RNTIs × 2^-24 | 0.21 to 1.02 of the law, none significantly above it | `make stats` |
| False detection with 8 of the 24 CRC bits checked, L = 2 and 8 | about L × 2^-8 per candidate | 0.74 to 0.90 of the law, none above it | `make test-stats` |
| Wake-up mode on AWGN, steady pattern, 20,000 windows per SNR | at most 1.3 decodes per occasion, miss rate as full search | 1.0135 (−4.6 dB, 1.02% missed) and 1.0867 (−5.5 dB, 7.0% missed) decodes per occasion, with the same windows missed as in full search | `make stats` |
| Random top-level test, 16 fixed seeds over the whole configuration space | every record, decision and release as the model | all pass | `make test-top-random` |
| Random top-level test, more seeds outside CI | every record, decision and release as the model | all pass. On the release 1.0 generator and RTL: seeds 40001 to 40450 (revisions `477d521` and `a080201`). On the current generator, which draws the core count, the scheduled-cell table and the cell masks, and the two-core RTL: seeds 50001 to 50720 on revision `cb38483` (13, 38 and 22 minutes with three jobs beside other builds), 3,033 configurations of which 992 at one core, 7,833 commands naming a scheduled cell. Since then the RTL has changed in logic only by the commit check of code 23, and these seeds were not run again | `make regress SEEDS=120 REGRESS_FIRST=50001`, `make regress SEEDS=360 REGRESS_FIRST=50121`, `make regress SEEDS=240 REGRESS_FIRST=50481` |
| RTL line and branch coverage (28 excluded points listed with reasons) | at least 90% | 99.9% of lines (1,681 of 1,683), 99.5% of branches (1,003 of 1,008), in the two-core CI run of revision `c52b2ce` | `make coverage` |
| Cover-point bins | every bin, or a listed known gap | 175 of 175 in the two-core CI run of revision `c52b2ce`, no known gap, among them core count against outcome order, merges across one to four cells and refusal code 23 | `make coverage` |
| Every candidate configured for an occasion decoded or skipped exactly once, with a recorded reason | proved with SymbiYosys | no counterexample in 16 cycles from reset (bounded), up to three candidates per occasion, every kind of occasion reached within the bound | `make formal` |
| The dispatch passes every outcome of the decoder cores exactly once and in issue order | proved with SymbiYosys at small sizes | proved for all time (abc pdr) for the dispatch rules, and by k-induction with k = 3 for the merge, at one core and at two cores with merge depths 2 and 3 (43 properties, about 90 s) | `make formal` |
| The occasion queue loses and duplicates nothing | proved with SymbiYosys | proved for all time at depths 3, 4 and 8 (the product depth) | `make formal` |
| The sorter keeps the L best paths, proved at small L | proved with SymbiYosys | proved by k-induction for L up to 4, in sorters of two, four and eight paths, and for L up to 8 at eight paths in three parts, composed by an argument in *Plaster-WUS formal proofs* (section Path-metric sorter) | `make formal` |
| Each decode finishes within a bound | proved with SymbiYosys | A schedule of at most N − 1 splits and 3N − 2 steps and nodes, and every instruction within its specified cost, are proved for all time for N = 32 to 512 and L = 1 to 8. Composed, a decode takes at most 421 cycles at N = 32 and 842 at N = 64, plus the cycles in which the CRC check holds the decoder, which are not proved. At N = 512 the composed bound for any frozen mask is 6,838 cycles, above the budget. For the 589 legal codes the walker is shown in simulation to issue the model's schedule, whose proved costs sum to at most 1,053 cycles at L = 8, and the worst trial measures 1,068 cycles with CRC holds. The stop bound (outcome within 16 cycles of an abort or early stop) is proved only to 24 cycles from reset. | `make formal`, `make test-list_dec-codes` |
| 43 one-line RTL faults, about half in control logic (13 of them drawn in the units that the second core and cross-carrier scheduling changed) | every one killed or proved equivalent, at most two waived | 36 killed, 6 proved equivalent, 1 waived (M26), none surviving; 17.9 minutes (1,073 s) with two jobs in the two-core `.ci/run` of revision `c52b2ce` | `make mutants` |
| CI run time | about 10 minutes for lint, test and elab, about half an hour with coverage, formal and mutants | 48.5 minutes (2,907 s) in all on two cores (23.1 for lint, test and elab, 0.1 coverage, 7.4 formal, 17.9 mutants), with 14,578,474 checks passed and 0 failed, on a clean clone of revision `c52b2ce` with an empty HOME, limited to two cores beside two layouts and a synthesis on the others. On two cores the ten-minute and half-hour aims are missed by 13.1 and 18.5 minutes. Later revisions change only documents. On all eight cores with nothing else running revision `a63fd3a` passed in 17.9 minutes (7.7 for lint, test and elab) | `.ci/run` |
| Whole design through the stock flow's synthesis, two decoder cores, slow corner before placement | 368.64 MHz (2,712.67 ps) | 1,336,009 cells, 166,382 flops, 10 register-file macros, 2 clock gates and 172,862 µm². Worst setup slack 413.7 ps (APB input to output), register to register 568.6 ps (decoder f or g step of core 0). Revision `c52b2ce` (current RTL), 41 minutes of flow synthesis | `make synth-top` |
| Unit synthesis, slow corner before placement | 368.64 MHz (2,712.67 ps) | every unit meets it, `plw_dec_core` and `plw_dec_dispatch` included; narrowest register-to-register slack 373.7 ps (decoder state to an LLR bank row in `plw_dec_core`), narrowest port path 318.6 ps (descrambler, input to output). Revision `c52b2ce` | `make synth` |
| Unit layouts, routed, at the slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack at 368.64 MHz (2,712.67 ps) | the block is laid out unit by unit, and the decoder core whole at one list path (*Plaster-WUS synthesis*, section Layout). At 368.64 MHz on revision `c52b2ce`, `plw_report_wr` (15,762 cells, WC setup 108.4 ps, BC hold 17.0 ps), `plw_descramble` (4,838 cells, 80.4 and 14.2 ps), `plw_dci_extract` (15,503 cells, 68.0 and 16.4 ps), `plw_dec_dispatch` (29,718 cells, 91.4 and 15.1 ps) and the decoder core `plw_dec_core` at one list path (69,588 cells, WC setup 103.9 ps, register to register 399.5 ps, BC hold 15.5 ps, `make pnr UNIT=plw_dec_core`) meet every check. `plw_cand_gen`, `plw_rate_recover`, `plw_regs`, `plw_skip_ctrl`, `plw_llr_fetch`, `plw_crc_check` and `plw_pm_sort` have no layout at 368.64 MHz (known issues). | `make pnr` |
| Gate-level reset from X, whole-design netlist | every control output 0 in reset and known after it, every internal ready and valid known after release | passes on the two-core netlist of 1,336,009 cells and macros (`make synth-top` at 368.64 MHz on revision `c52b2ce`) for the eight control ports, both clock enables and 665 internal ready and valid nets, with 136,380 checks. Build 95 s and 13.8 GB, run 106 s and 5.0 GB. Release 1.0 (one core, revision `ccc408f`) passed with 86,079 checks | `make gl-reset` |
| Whole design at two list paths (`LIST_MAX` = 2), two decoder cores, slow corner before placement | 368.64 MHz (2,712.67 ps) | 655,622 cells, 96,678 flops, 10 macros, 2 clock gates and 88,878 µm², with the flow's synthesis in 15 minutes (919 s) at 2.0 GB. Worst setup slack 413.7 ps (APB input to output), register to register 809.7 ps (decoder state of core 0 to an LLR bank row). Revision `c52b2ce` (current RTL). Release 1.0, with one core, gave 320,871 cells and 800.0 ps register to register at 2,713 ps (revision `7986405`) | `make synth-top GL_LIST_MAX=2` |
| Gate-level reset from X, two-path netlist | every control output 0 in reset and known after it, every internal ready and valid known after release | passes on the two-core two-path netlist of revision `c52b2ce` (368.64 MHz) for the eight control ports, both clock enables and 377 internal nets, with 78,204 checks. Build 45 s and 7.0 GB, run 65 s and 2.5 GB. Release 1.0 (one core, 273 internal nets) passed with 56,991 checks | `make gl-reset GL_LIST_MAX=2` |
| Top-level test on the netlist | one top-level case bit for bit | On the two-core two-path netlist no build has finished. Builds were stopped after 59 and 79 minutes of verilation at 6.2 GB to give the memory to layouts, in a step that counts a list once for each cell instance; a build with `-fno-inline`, which leaves that step out, is described in *Plaster-WUS verification*, section Gate-level simulation. On the one-core two-path netlist of release 1.0 (revision `7986405`) with the testbench of revision `3b94ed3`, `e2e_list1` passes with 26 records, 10 releases, 26 AXI bursts and 196 checks, and ends at cycle 70,316 as in the RTL. Build 40 minutes (2,424 s) at 6.2 GB peak beside a two-core CI run, run 18 s. `wake_modes` (362 checks, 12 s) and `registers` (1,491 checks, 1 s) pass on it too. The sequential cells come from cycle models that `make gl-cells` checks against the library's models (299,999 checks) | `make gl-top GL_LIST_MAX=2` |

The decoder figures are bit-exact against the reference model at every list
size. The cycle counts of the tests were measured before the commit check of
code 23 was added to the register block, which is the one change of logic
since revision `e71360b`, and they were not measured again. The eight-core CI
run of revision `6a907c4`, which holds that check, passed every test that
fails on a missed cycle target. You will find the statistical figures, with
their methods and confidence bounds, in *Plaster-WUS decoder statistics* and
the synthesis figures in *Plaster-WUS synthesis*.

## Known issues

| Item | Reason |
|---|---|
| Abort of a command whose `WINDOW` waits for a discarded 2_6 try placed only in part | `abort_window_late` and `abort_window_behind` sweep the abort of a command that reuses the window tag, with 2_6 candidates only, cycle by cycle across the place where it gets `WINDOW`. The discarded try is the first or second one in the front or the decoder, a try whose outcome a full ring holds, or a try behind one or two normal decodes of the aborted command. That place shows at no port, so each of these rounds accepts any of the summaries that the specification allows, and each sweep is only required to show both sides. A `WINDOW` given early but at least three cycles after the first abort, or shown as a missed abort, would therefore still pass them. `abort_window_reuse` sweeps a reusing command that has two normal decodes and accepts a summary only where `CNT_TRIALS`, read just before or after the abort, shows its count of normal outcomes. It fails an abort shown as missed while one of the two outcomes has returned, and `ABORTED` 2_6 candidates after both. While none has returned, which is where its crossing lies on the current RTL, it accepts every summary, so an early `WINDOW` still passes there. It also relies on `CNT_TRIALS` counting an outcome within 2 cycles before and 4 cycles after it reaches the disposition table, which the specification does not state. No case sweeps a reusing command with normal decodes behind a ring-held try or behind normal decodes of the aborted command. |
| One abort sweep relies on the front's timing at two cores | The sweep of `abort_window_behind` behind one normal outcome writes the abort 10 cycles after the first normal outcome is observed, and takes the second normal decode (a hit) to be still running in the other core then. This holds because, on the current front, the second decode starts about 45 cycles after the first. If a later front fills contexts faster, the round fails on its records and its `CNT_TRIALS` read. It does not pass falsely. |
| Few trials in flight for commands of one or two decodes | The skip controller holds two commands at a time, so with commands of one decode each at most two trials are in flight, and the pool of four contexts cannot run ahead of the cores. No target covers such traffic, and it was not measured. |
| `GLOBAL.CORES` must be written | A commit with `GLOBAL.CORES` = 0 is refused with `CFG_ERROR` code 22, as is a value above `DEC_CORES`. Software written for release 1.0, which leaves the field at 0, must therefore set it before its first commit. It must also set `CMD1.CELL_MASK` in each command, because a command whose mask is 0 is refused with `CMD_ERROR` code 8, and write the class mask of each search space set to `SS_CLASSES` and the size classes to `CLASS_CFG`, as the register map of the *Plaster-WUS interface specification* gives them. |
| Carrier indicator of a merged candidate read by the class it keeps | When candidates of two size classes merge, the record takes the class of the earlier candidate, and the carrier indicator is read only where that class has one. A later class with a carrier indicator, merged into one without, gives a record with `CIF_VALID` clear. `make test-top-cell_cif_merged` merges such pairs in both orders and checks these records. |
| Full-CRC false-detection bound at L = 8 not shown | A `make stats` run of 2.4 × 10^8 decodes at A = 12, fixed before it started, measured 4.75e-7, which is the law itself (8 × 2^-24 = 4.77e-7). Its 95% upper bound of 5.55e-7 therefore stays above the law, and more decodes will not bring it below. |
| `AXI_MAX_OUTSTANDING` and `LLR_READ_LATENCY` checked only in simulation | An illegal value of either (not a power of two of at least 2, or 0) stops a simulation at its start through an assertion of the report writer or the LLR fetch, but `plw_top` has no elaboration check of them, so slang, Verilator lint and synthesis accept it (slang builds `plw_top` at `AXI_MAX_OUTSTANDING` = 3 and at `LLR_READ_LATENCY` = 0). `make test-params-refused` does not try these two. |
| N = 32 and 64 never occur through the ports | With K of at least 36 and E = 108 × AL, the mother code is 128 or more. Those paths are checked only in the N-selection sweep of the rate-recovery unit, in the direct N = 64 trial of the decoder and in the decoder proofs of `make formal`. |
| Decode length proved in parts | The schedule length and the cost of each instruction are proved for all time for all N and L. Rate recovery uses only N = 128 to 512, and the compositions that `make formal` proves at N = 32 and 64 (421 and 842 cycles) therefore apply to no legal code. For each of the 589 legal codes, `make test-list_dec-codes` shows in simulation, instruction by instruction, that the walker issues the schedule of the reference model, whose proved costs then sum to at most 1,053 cycles at L = 8 (A = 140, AL8 or AL16). Two parts are not proved. One is the equality of the walker with the model (simulated once per code and list size), and the other is the cycles in which the CRC check holds the decoder (measured at 15 or fewer at L = 8 and 28 at L = 1, with one payload and one RNTI per code). The 1,068 cycles of the worst trial are therefore a measurement. An arbitrary frozen mask at N = 512 still composes to 6,838 cycles, and the stop bound is proved only to 24 cycles from reset. |
| Sorter at L = 8 proved in parts | `make formal` proves the L = 8 sorter in three parts. One step of their composition (ranks that differ and lie below the candidate count take every value below it) is argued by hand in *Plaster-WUS formal proofs*, section Path-metric sorter, and not checked by a solver. |
| Abort meeting an early stop checked only in the decoder unit test | A planted fault that ends a trial as `EARLY_STOP` when its abort mark and its early stop come in the same cycle is found by `make test-list_dec`, whose two marked trials meet the early stop in that cycle, but by no top-level case, because the skip controller discards every outcome of an aborted command. The trials cover one code at L = 8 and one at L = 1, and only the same cycle. It is a deliberate test bug in a copy (*Plaster-WUS mutants*, Fault probes). |
| Mutant equivalence not proved with eqy or mcy | An eqy run on `plw_crc_check`, which no make target repeats, split it into up to 1,988 partitions by net and took over an hour. `dv/mutants/equiv.py` therefore runs the equivalence passes of Yosys directly (M16). M28, M29, M30 and M33 are proved by `dv/mutants/nextstate.py`, which compares the next-state logic of the two copies with the SAT solver of Yosys or with ABC. |
| Puncturing, shortening and the pre-frozen set checked against a second reading only | py3gpp 0.6.0 implements only the repetition case. `make test-model-polar` compares the model on all 589 legal codes with a separate reference written from TS 38.212 sections 5.3.1 and 5.4.1, and `make test-rate_recover` compares the RTL with the model on the same codes. Both readings come from the same text and share the reliability sequence and input interleaver of py3gpp, and no outside implementation of puncturing or shortening has been run against them. |
| Platform register-file stubs disagree with their LEF | The Verilog stubs of `fakeregfile_64x64` and `fakeregfile_128x64` show one-port pins. The models in `rtl/macros` follow the LEF and Liberty, and they model a same-cycle read and write of one row as returning the old word. If you use a real macro, you must check it for this. |
| Reset paths not timed in the whole design | Before placement the synchronized reset is one unbuffered net, and the timing step of `make synth` therefore sets the paths of the synchronizer false. The unit layouts time recovery and removal from the reset port of the unit and meet both at both corners. However, the synchronizer, its buffer tree and the clock gates of the decoder cores sit in `plw_top`, which is not laid out whole. The paths from the synchronizer to the enables of the clock gates are therefore not timed. |
| Top-level test on the netlist only at two list paths and one core | `make gl-top` has run only on a netlist of release 1.0, with one decoder core. `make gl-reset` passes on the two-core netlists at two paths and at the full size. The two-core two-path netlist has about the cells of the full-size release 1.0 netlist, and its Verilator build spent over 59 minutes in one step that walks a linked list without finishing. `make gl-top` has passed on the two-path netlist (`GL_LIST_MAX=2`), not on the full-size netlist, which has about twice the cells and was not tried. Verilator 5.052 refuses hierarchical verilation of the testbench, whose classes use timing, and Icarus cannot compile the testbench. The run takes the library's models of the combinational cells and cycle models of the three sequential cells, because Verilator turns the timing-check notifier of every library flop into an event trigger and the run with them had not ended after 100 minutes. `make gl-cells` compares the cycle models with the library's models, and unknown values are checked only by `make gl-reset`. |
| `plw_skip_ctrl` misses fast-corner hold, and has no layout at the current RTL | Every figure of this row was timed at 2,713 ps, the period of the constraints before 368.64 MHz. In release 1.0, its first layout (`make pnr`, revision `a080201`) meets every check but BC hold, which it misses by 5.7 ps (17.7 ps in total) from `issue_idx[1]` to the read address of a macro of `u_cand_ram`, whose clock pin is reached through 49 ps of wire after hold repair. The second attempt (revision `7986405`) repaired hold to 40 ps instead of 20 ps to cover that wire. Repair could not reach the larger margin, grew the cell area by 34.5 %, and global routing then failed with congestion (GRT-0116, 542 overflows), so the first layout stays the best figure and `make pnr` keeps the 20 ps margin. Its detailed router needs the machine to itself (18.2 GB here, 54 minutes with five threads). A unit layout took 6 minutes to 3 hours here, about two thirds of it in the detailed router. The descrambler at the 40 % utilization of the other units stopped in global routing with congestion too high, so `make pnr` lays it out at 20 %. At the current RTL (16 trials in flight), one layout with one more hold repair after global routing at the fast corner's span (`PLW_GLOBAL_ROUTE_HOLD_REPAIR`) reached 105,859 cells after hold repair and, on the global-route parasitics, 20.3 ps of BC hold slack (38.2 ps at the macro read addresses) and −0.4 ps of WC setup on `outcome_ready_o`. Its detailed router was then stopped by the out-of-memory killer at 22.9 GB, alone on the machine, so it has no routed figure. That run ended on its own and counts as the first attempt at the current RTL. At the release 1.0 memory per cell it needs about 27 GB; it needs a larger machine or a layout split into submodules. Since then hold repair uses the library's hold buffers and the port clock span takes the rising edge alone. Clock tree synthesis of the same placement then ends at 80,969 cells instead of 103,087, about 21 GB in the router at the release 1.0 memory per cell, and the unit has not been laid out again. |
| Units changed by the second core not laid out again | `plw_rate_recover` and `plw_regs` changed with cross-carrier scheduling and the context pool, and their routed layouts are those of release 1.0, at 2,713 ps. `make synth` times both with positive slack at 368.64 MHz on revision `c52b2ce`. `make pnr UNIT=plw_regs` on revision `dcf0049` (synthesized 59,849 cells, 103,423 instances in the router after 18,042 hold insertions) failed its first attempt: its detailed router, alone on the machine, was killed by the out-of-memory killer at 24.3 GB in its first iteration. Two earlier routes of that layout, beside other jobs, were killed at 12.9 and 15.8 GB and are not counted. That layout ran with the repair settings before the hold buffers were allowed. `plw_rate_recover` has not been tried at the current RTL. `make pnr UNIT=plw_cand_gen` at 368.64 MHz on revision `c52b2ce` (78,682 cells from the flow's synthesis, 91,039 after global routing with 377 hold insertions) failed its first attempt: its detailed router, with six threads and alone on the machine, was killed by the out-of-memory killer at 24.4 GB at 90 % of its first iteration. A second attempt, from the global route with fewer threads, was not started for lack of time. |
| Layouts of seven units timed only at 2,713 ps | The constraints gave 2,713 ps until revision `c52b2ce` set 368.64 MHz (2,712.67 ps), and the routed databases of the earlier layouts were not kept, so they could not be timed again. `plw_cand_gen`, `plw_rate_recover`, `plw_llr_fetch`, `plw_crc_check`, `plw_pm_sort`, `plw_regs` and `plw_skip_ctrl` therefore have no layout at 368.64 MHz. Their best layouts, all of release 1.0 RTL and timed at 2,713 ps, are `plw_cand_gen` (WC setup 112.0 ps, BC hold 13.9 ps), `plw_rate_recover` (WC setup 427.7 ps, BC hold 1.8 ps), `plw_llr_fetch` (771.0 and 14.6 ps), `plw_crc_check` (322.6 and 17.5 ps), `plw_pm_sort` (726.4 and 12.0 ps) and `plw_regs` (70.6 and 12.6 ps), each meeting every check, and `plw_skip_ctrl`, which misses BC hold by 5.7 ps. The layouts of the decoder's submodules in release 1.0 are at 2,713 ps too (*Plaster-WUS synthesis*, section Layout results). |
| Hold repair of unit layouts pessimistic at one corner | An SDC latency cannot differ by corner, so `syn/pnr_repair.tcl` times hold at clock pins of the unit's tree and lowers the minimum port delays of each direction by the most that this view is more optimistic than the routed timing at either corner (up to 51.8 ps for the outputs of `plw_cand_gen` in its release 1.0 layout). At the other corner repair therefore adds hold delay that the routed timing does not need. The routed timing of each corner decides. |
| Decoder core laid out whole only at one list path | At two paths the decoder alone synthesizes to 94,582 cells and would need an estimated 28 to 33 GB in the detailed router, more than the 24 GB of the build machine. `make pnr UNIT=plw_dec_core` therefore lays out the core at `LIST_MAX` = 1, where it meets every check at 368.64 MHz (69,588 cells, WC setup 103.9 ps, register to register 399.5 ps through the f and g unit into an LLR bank row, BC hold 15.5 ps) on revision `c52b2ce`. The core at two, four and eight paths, and L = 8 in particular, is timed only by `make synth` (register to register 568.6 ps). The release 1.0 layouts of the decoder's submodules are kept as history. Timed at 2,713 ps, three of them miss WC setup on paths from an input port to an output port under the port budgets (the f and g unit by 126.8 ps, the LLR bank by 8.9 ps and the path module at two paths by 405.5 ps, each after two attempts), the kind of path that the whole-core layout times between flops. |
| Decoder clock trees not measured | The clock gates of the decoder cores sit in `plw_top`, which is not laid out whole, so the skew between the gated and the free-running sinks is not measured. |
| Two mutant proofs rest on stated limits, and two kills on Verilator's reads past an array | M33 is proved on the schedule walker fed with the code length that the decoder holds for a walk (at most N_MAX_LOG2, unchanged from the start to the end instruction). Without that limit a changed code length moves the walk past the end of the code. M28's proof over the skip controller and LLR fetch makes every undefined value zero in both copies, because it runs in ABC on two-valued logic (see "Next-state check" in Plaster-WUS mutants). M01 and M22 are killed only because Verilator reads a missing array entry from the bits above it, where a four-state simulator would read an undefined value. |
| A probe fault seen only by an RTL assertion | Of the third fault probe (*Plaster-WUS mutants*, Fault probes), a shift index reduction that leaves a multiple of the bundle count at the count changes no bundle position, because the interleaver sum still wraps it once. The top-level cases find it only through the assertion `plw_fetch_map_shift_reduced`, so a run without the RTL assertions would not. It is a deliberate test bug in a copy. |
| Records before a reset in `traffic` and `reset_access` not compared | Both cases reset the block during a decode, and the records expected before that reset are allowed to be cut short. Because the design writes none of them before the reset, none is compared, and the AXI bursts before it are only checked not to exceed those records. |
| Only the newest release tag of a poll compared | `LLR_RELEASE` shows the count of releases and the tag of the newest one. When several releases come between two polls, the tags before the newest are not compared. |
| Random aborts need not take effect | Each abort of `randomized` accepts every summary that the model allows for some abort point, including an abort that comes too late to act. A seed therefore passes even when none of its aborts took effect. Only the directed abort cases place the abort and require its effect. |
| Extra outputs at the end of a case can go unseen | A case ends 2,000 cycles after its last expected output, and a record, release, decision or AXI burst that comes later is not read or counted. Because the power controller sees a decision only when it accepts it, an extra decision can also go unseen at the end of a case that holds `ready` low. No case ends that way. |
| CI aims missed on two cores | `.ci/run` on two cores took 23.1 minutes for lint, test and elab and 48.5 minutes in all on revision `c52b2ce`, against aims of about 10 minutes and half an hour. Every top-level case runs at both core counts, which doubles the top-level runs. With more cores it takes less, because it runs one make job, proof or mutant per core. |
| Package functions not measured by coverage | Verilator 5.052 places no line or branch point in a package function. The functions of `plw_rate_recover_pkg` and `plw_ram_pkg` are therefore not in the totals of `make coverage`. |
| Contexts refilled in strict order | Rate recovery fills its four contexts in turn, so a context that a core releases early is filled again only when the fill pointer comes back to it. This costs throughput, not correctness, and the throughput targets are met with it. No case measures the cost. |
| One-path build runs at two cores only | The top-level build with `LIST_MAX` = 1 runs `e2e_list1` and `list_max` with two cores in use and not again with `GLOBAL.CORES` = 1. |
| `LIST_MAX` = 4 not simulated in CI | `make lint` checks `plw_top` with Verilator and slang at `LIST_MAX` = 8, 4, 2 and 1, and the sorter proof of `make formal` runs at four paths. The top-level tests build `plw_top` with `LIST_MAX` = 8, 2 and 1 and the decoder unit test builds 8 and 1, so no simulation runs the block with `LIST_MAX` = 4. |
