Design review
=============

Before design work started, reviewers who had no part in the plan reviewed it
by working concrete cases through it. A later reading of the plan and the
requirements gave a second set of cases. Each fault in the table below was
shown with a concrete case. For each fault, the table gives the fix that the
specification now carries and the test or run that covers it, with whether it
passes. If the coverage of a row is incomplete, you will also find that row in
the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Paths that failed a distributed CRC bit were pruned and the list
       refilled, so on noise about four of eight paths reached the end
       passing every unmasked bit and false detections rose to about 2^-14
       per candidate
     - high
     - sticky fail flag per path that follows the sorter; the list evolves as
       in plain CA-SCL; early stop when every path is flagged
     - ``make test-list_dec`` (noise-only trials end in early stop bit-exact with the model at L = 1 to 8, flagged paths stay in the list) and ``make test-stats`` (8-bit false-detection law); passes
   * - R2
     - A commit applied at the next pop, not in queue order, so commands
       pushed before it were searched with the new sizes, and shadow writes
       after it leaked in
     - high
     - the commit snapshots the shadow into a pending bank and queues a
       marker; one pending commit; a second one is refused
     - ``make test-top-commit_order``; passes
   * - R3
     - 2_6 handling keyed on the size class, so a 2_0 DCI with SFI-RNTI on a
       shared class was read as a wake decision
     - high
     - a decision only from a hit matched to the PS-RNTI entry in a wake-up
       occasion
     - ``make test-top-wake_modes`` (2_0 and 2_6 on one size class, the SFI-RNTI hit makes no decision); passes
   * - R4
     - The commit summed every set of a CORESET and refused a legal
       configuration (a common set of 10 every slot, two UE sets of 30 on
       alternate slots)
     - medium
     - the limit is checked per command against its mask, ``CMD_ERROR``
     - ``make test-top-limits`` (the common set of 10 with two UE-specific sets of 30, the over-limit mask); passes
   * - R5
     - The history cleared at the next pop after a commit, and an old-epoch
       2_6 hit still in flight wrote a stale entry
     - low
     - history entries carry the epoch; hits older than the last clear are
       ignored
     - ``make test-top-wake_modes`` (a commit changing the 2_6 set while a 2_6 trial is in flight) ``make test-top-wake_history`` (a commit changing only the PS-RNTI value), ``make test-top-wake_commit`` (which commits clear the history) and ``make test-top-epoch_wrap`` (clears and hits on both sides of the epoch wrap); passes
   * - R6
     - The wake budget stopped the history from learning: with the 2_6 DCI at
       AL8 m = 1 and a budget of 2, every window missed
     - high
     - the budget applies only while the history holds an entry and the
       previous window was decided by a hit
     - ``make test-top-wake_modes`` (placement beyond the budget learned in the first window), ``make test-top-wake_steady``, ``make test-top-wake_steady_noisy`` (windows missed over AWGN, bit-exact with the model) and ``make stats`` (the same windows missed as full search at −4.6 and −5.5 dB); passes
   * - R7
     - A window was decided before an earlier occasion's 2_6 outcome
       returned, giving two contradicting decisions
     - high
     - wake-up tries are serialized across occasions; window changes act once
       all earlier wake-up outcomes are in
     - ``make test-top-wake_modes`` (back-to-back occasions of one window and of two windows with the first try still decoding); passes
   * - R8
     - An error response in the middle of four outstanding bursts lost a
       summary or exposed a stale slot
     - high
     - the failed record is written again to the same slot after the clear;
       the write pointer advances in slot order past OKAY slots only
     - ``make test-top-traffic`` (an error response in the middle of four outstanding bursts, replayed after the clear) and ``make test-top-axi_errors`` (two failed bursts of four, a failed rewrite, a failed burst that fills the ring); passes
   * - R9
     - A ring full for longer than a slot let the demodulator overwrite the
       LLR buffer, so queued candidates decoded the next occasion's LLRs
     - high
     - per-occasion ``LLR_RELEASE`` with interrupt and a stated contract
     - ``make test-top-traffic`` (ring full over several occasions, the demodulator writes only after release) and ``make test-top-wake_stall`` (``LLR_RELEASE`` read while the power controller holds ``ready`` low); passes
   * - R10
     - A normal candidate merged with a 2_6 set was wake-handled, losing a 1_0
       DCI or taking a C-RNTI hit as the wake hit
     - high
     - wake-up rules apply only to candidates whose sets are all wake-up sets
     - ``make test-top-wake_modes`` (a 1_0 candidate merged with a 2_6 candidate in a wake-up occasion); passes
   * - R11
     - The decoder budget of 1,250 cycles had no margin with splits of four
       to five cycles
     - medium
     - split loop of at most three cycles; node, split and cycle counts from
       the schedule before the RTL; parallelism chosen from them
     - ``make test-list_dec-codes`` (worst trial over every legal code 760, 825, 944 and 1,068 cycles at L = 1, 2, 4 and 8, budget 1,250, three cycles per split) and ``make test-top-core1-throughput`` (32 worst-case decodes in 34,550 of 46,080 cycles with one core in use); passes
   * - R12
     - One-port macros collided on every f/g step, and the list of
       macro-sized arrays was wrong
     - medium
     - no access pattern needs two accesses to a one-port array in a cycle;
       array sizes restated
     - the decoder keeps each path's LLR bank (4,088 bits) and partial-sum store (511 bits) in flops, below the macro size, and splits every stage above 4 into a lower and an upper array with one read and one write per cycle, so no one-port macro is used and the pattern is also legal for a 1R1W register file; ``make synth`` meets 368.64 MHz at the slow corner in its unit step of ``plw_dec_core`` (373.7 ps register to register); ``make test-top-throughput`` passes
   * - R13
     - The statistical targets cannot be shown in CI time (the false
       detection bound at L = 8 needs about 6.3 million decodes)
     - medium
     - CI checks the laws cheaply; a target outside CI states trial counts and
       bounds
     - ``make test-stats`` (8-bit false-detection law, block error rate at two points for each of A = 12 and A = 140, and at two more for A = 140 at aggregation level 16) in CI; ``make stats`` outside CI states trial counts and bounds; passes in CI, and the full-CRC false-detection bound at L = 8 is not shown
   * - R14
     - A sequential divider in the candidate generator took about 820 cycles
       for a 64-candidate list
     - medium
     - reciprocal constant tables proven exhaustively and a constant power
       table; no divider
     - ``make test-cand_gen`` (exhaustive check of the reciprocal tables, 90 cycles for a 64-candidate list); passes
   * - R15
     - A per-window try budget missed every second wake-up when the 2_6 DCI
       always came in the second occasion of a window
     - high
     - the budget applies to each occasion, so the remembered candidate is
       tried in every occasion until the window is decided
     - ``make test-top-wake_modes`` (two occasions per window with the 2_6 DCI always in the second); passes
   * - R16
     - An occasion that reads no LLRs (all ``WINDOW``, command error,
       flushed) never released the buffer, so reception hung
     - high
     - every accepted command is released in queue order once none of its
       candidates can be fetched and its reads have returned
     - every top-level test polls ``LLR_RELEASE`` and checks its count and newest tag against the model's releases in order (releases between two polls are seen only by their count), including commands with no reads (``make test-top-limits``, ``make test-top-flush``, ``make test-top-wake_modes``); passes
   * - R17
     - The 64-candidate limit counted duplicates and refused ten common sets
       that need only seven decodes
     - medium
     - the 64 limit applies after duplicate merging; up to 96 candidates each
       get a disposition in the one summary record
     - ``make test-cand_gen``, ``make test-top-limits`` (ten common sets merged to seven decodes) and ``make test-top-largest_occasion`` (96 candidates with 64 decodes, a disposition for each of the 96); passes
   * - R18
     - A waiting wake decision could be overwritten by a later no-wake
       decision, and the payload changed while valid was high
     - high
     - decisions wait in a four-entry queue and are held until accepted; a
       full queue holds back wake-up tries, defaults and later commands
     - ``make test-top-wake_modes`` (decision queue full while the power controller holds ``ready`` low), ``make test-top-wake_stall`` (what waits and what goes on while the queue is full) and ``make test-top-wake_stall_overflow`` (the occasion queue filled behind such a stall until a push is refused); passes
   * - R19
     - A flush with a commit marker in the queue left the behaviour open and
       could block every later commit
     - medium
     - a flush marks only commands; markers take effect in their place
     - ``make test-top-flush`` (flush with a commit marker in the queue); passes
   * - R20
     - An abort named no occasion and could discard the next one when the
       current one had just finished
     - medium
     - the abort carries a tag and acts only on that command while its summary
       is not yet made
     - ``make test-top-abort`` (abort of a built list, abort in the middle of a decode, abort of an absent tag); passes
   * - R21
     - Timing repair of the unit layouts gave the port clock one latency
       range for both corners, so a hold check ran between the fast corner's
       shortest and the slow corner's longest insertion delay; the first
       layout of ``plw_rate_recover`` needed about 190 ps of hold delay on
       every flop-driven output (−190.4 ps on ``ctx_info_o``) and failed in
       detailed placement (DPL-0036)
     - medium
     - setup is repaired with the slow corner's span, hold with the minimum
       port delays at clock pins of the tree, whose delay follows each
       corner, lowered so that repair never sees more slack than the routed
       timing of either corner
     - ``make pnr UNIT=plw_report_wr``, ``plw_descramble``, ``plw_cand_gen``
       and ``plw_llr_fetch`` (each meets every check with the new repair)
       and ``make pnr UNIT=plw_rate_recover`` (meets every check with an
       earlier form of it); passes
   * - R22
     - The occasion queue could overflow while a full decision queue held the
       block, and no rule said what a refused push leaves behind or whether
       the queued commands survive the stall
     - medium
     - a refused push gets ``PSLVERR`` and ``QUEUE_OVERFLOW`` and leaves no
       trace; the queued commands complete in order once the power
       controller takes a decision
     - ``make test-top-wake_stall_overflow`` (queue filled behind a stall on
       a first try and behind a stall on a closing default, one push refused
       in each, every record, decision and release as the model); passes
   * - R23
     - An aborted last command of a window sends the default while one of its
       2_6 tries is still in the front or the decoder, and a later command
       that reuses the window tag could be given ``WINDOW`` before that try
       has passed, or be held for ever
     - medium
     - ``WINDOW`` is given where the first 2_6 try would be issued, after
       every earlier wake-up try has returned, discarded ones included
     - ``make test-top-abort_window_discard`` (eight placements of the abort
       in the fetch, rate recovery and decode of the first and second try and
       behind a full ring), ``make test-top-abort_window_late`` (the abort
       of the command that reuses the tag swept cycle by cycle across the
       place where it gets ``WINDOW``, behind a discarded first or second
       try in the front or the decoder), ``make test-top-abort_window_behind``
       (the same sweep behind a try whose outcome a full ring holds and
       behind normal decodes of the aborted command) and
       ``make test-top-abort_window_reuse`` (a reusing command with normal
       decodes, its summaries narrowed by ``CNT_TRIALS``); all four pass.
       The place where ``WINDOW`` is given shows at no port, so it is checked through the
       records that follow it, and the sweep is required to show both sides

Second decoder core and cross-carrier scheduling
------------------------------------------------

The change that added the scheduled-cell table, the cell mask of the command
and the second decoder core was reviewed in the same way, by a reader who had
not written it. Each case in the table below broke the plan as it then stood.
Every top-level case named here runs at ``GLOBAL.CORES`` = 2 as
``make test-top-NAME`` and at ``GLOBAL.CORES`` = 1 as
``make test-top-core1-NAME``, against the same expected outputs. The
exception is ``cores_commit``, which sets the core count itself and changes
it at each of its commits.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - X1
     - At 30 kHz a scheduling cell and three scheduled cells, each within the
       limits of TS 38.213 Tables 10.1-2 and 10.1-3 for one cell, needed 68
       decodes in one occasion with no duplicate, so the whole command was
       refused, the scheduling cell's own DCIs included
     - high
     - the command carries a mask of scheduled cells, one cell always fits
       the 96 raw and 64 decode limits, and an occasion that needs more is
       pushed as several commands with disjoint cell masks over one LLR base,
       whose region stays in use until the last of them is released
     - ``make test-top-cell_split`` (the four cells in one command get
       ``CANDIDATE_LIMIT``, the same occasion as two commands over one region
       finds all nine DCIs, and the next occasion reuses the region only
       after the second release) and ``make test-top-command_checks_cells``
       (limits counted over the masked cells, two scheduled cells at exactly
       64 decodes); both pass at both core counts
   * - X2
     - The size-class table could not hold 1_0 in the common set, 2_6, and
       0_1 and 1_1 of each of four cells (ten sizes), so one cell's format was
       never searched
     - high
     - 16 size classes, four per serving cell as TS 38.212 section 7.3.1.0
       allows
     - ``make test-top-size_classes_many`` (eleven classes in use in one
       wake-up occasion, class 15 among them, each with its own field and a
       DCI found, twice) and ``make test-top-config_checks_cells`` (the
       checks of the classes that only a cross-carrier entry names); both
       pass at both core counts
   * - X3
     - Two scheduled cells with equal 1_1 sizes in two classes on one AL16
       CCE set were not merged, so one PDCCH was decoded twice and gave two
       DCI records and a hit count of 2
     - medium
     - duplicates are keyed on payload size, not size class; the earlier
       candidate keeps its class and takes the set, cell and RNTI bits of the
       later one; two classes merge only if neither is a wake-up candidate
     - ``make test-top-cell_duplicates`` (every candidate of cell 1 merged
       into one of cell 0, one AL16 decode and one record with both cell
       bits, found with an RNTI that only the class of cell 1 carries; the
       AL16 candidates of three and of four cells decoded once with all their
       cell bits; 2_0
       and 2_6 of one size kept apart in a wake-up occasion and merged
       outside one) and ``make test-top-cell_cif`` (the carrier indicator of
       a merged candidate checked against both cells); both pass at both core
       counts
   * - X4
     - Clearing a deactivated cell's entry to stop its decodes lowered
       M_max, which moved the AL8 candidates of the other cells away from
       where the network hashes them, so their DCIs were missed
     - medium
     - a configured flag per entry sets M_max, and the cell mask of the
       command says which cells are monitored, with no commit
     - ``make test-top-cell_left_out`` (cell 2 left out of the mask, the
       candidates of cells 0 and 1 where they are with every cell masked, and
       their DCIs found at places that a cleared entry would move),
       ``make test-top-cell_mmax`` (M_max of a scheduled cell moves the
       scheduling cell's own candidates) and ``make test-top-cell_wrap``
       (n_CI of 7 added to the largest Y carries candidates across the
       CORESET end); all pass at both core counts
   * - X5
     - The claim of identical outputs with one core and with two failed for
       events timed in cycles: an abort 400 cycles after the first outcome
       found the second trial still decoding with one core but already
       reported with two
     - medium
     - the claim holds only where no abort, flush or power-controller stall
       is placed by cycle count; the specification states their results by
       outcomes that have reached the disposition table and commands that
       have left the queue, and the tests place such events by those points
       or accept exactly the results allowed where they landed
     - ``make test-top-cores_abort`` (ten aborts placed by ``CNT_TRIALS`` or
       by the first LLR read of the command ahead, while a worst trial, of
       the aborted command or of the command ahead, holds the count, which a
       read right after each abort confirms; a probe of the hand-overs and
       outcomes of each core in the two-core run showed the short trials of the aborted command waiting
       in a context, decoding in the other core and waiting in the merge at
       those points), ``make test-top-cores_reset``,
       ``make test-top-cores_backup``, ``make test-top-cores_order``,
       ``make test-top-cores_commit`` and ``make test-top-cores_wake``; all
       pass at both core counts
   * - X6
     - An enabled UE-specific wake-up set with a configured cross-carrier
       entry passed the commit check. The wake-up history keys on the set,
       aggregation level and m, not on the entry, so a wake hit on one cell
       put the candidates at that place first on every cell. DCI format 2_6
       carries no carrier indicator and applies to the scheduling cell
       (TS 38.212 section 7.3.1.3.7, TS 38.213 section 10.3), and the
       standard gives such a configuration no meaning
     - low
     - the commit refuses it with ``SET_CELL_WAKE`` (code 23), the last of
       the checks, with the set in ``CFG_ERROR.INDEX``
     - ``make test-top-config_checks_cells`` (wake-up sets with entry 1 and
       with entry 3 refused, codes 18, 19 and 22 ahead of code 23, and a
       normal UE-specific set with the same entries and a disabled wake-up
       set with an entry accepted); passes at both core counts
