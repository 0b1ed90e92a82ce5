Plaster-WUS verification
========================

The top-level testbench runs ``plw_top`` against vector files that the
transaction-level reference model (the Python package ``plw_model`` in
``dv/model``) writes at build time. Each test case is a short Python file that
builds a scenario. The scenario holds the APB program that software runs, the
LLR buffer image of each occasion, and the records, power decisions and LLR
releases that the block must produce. The payloads are encoded with py3gpp
through the polar, scrambling and fetch functions of the model, sent as
unit-amplitude BPSK through AWGN and quantized to 8 bits. All expected values
come from the model. When a case also states register values from the
*Plaster-WUS interface specification*, they are cross-checked against the
model as the vectors are written, and a disagreement stops the build of the
vectors.

Testbench
---------

The testbench is plain SystemVerilog with classes. Verilator builds it once
with ``--binary --timing --assert`` into ``build/top/obj``, and the build is
reused for all cases. For the cases that need a build with fewer list paths
(``TOP_SMALL_CASES`` in ``dv/top/test.mk``), a second build into
``build/top_list2/obj`` sets the testbench parameter ``LIST_MAX`` to 2, which
the testbench passes to ``plw_top``, and the model writes their vectors for
that ``LIST_MAX``. A third build into
``build/top_params/obj`` sets ``LLR_READ_LATENCY`` to 3,
``AXI_MAX_OUTSTANDING`` to 2, ``AXI_ID`` to 5, ``OCC_QUEUE_DEPTH`` to 4 and
``DEC_CORES`` to 1, which the testbench passes to ``plw_top`` and which its
LLR buffer, AXI slave, queue fills and clock gate checkers follow. The cases
of ``TOP_PARAM_CASES`` run on it as ``make test-top-params-<case>``, from
vectors that the model writes for a queue of four entries and one decoder
core into ``build/top_params/vectors``, with their logs in
``build/top_params``. All models drive the block on the falling clock edge
and sample its outputs just before the next rising edge. This handles
combinational ready signals and avoids races with the design.

Every case runs twice on the default build, which has two decoder cores. The
vectors of ``make test-top-<case>`` write ``GLOBAL.CORES`` = 2 with every
configuration, and those of ``make test-top-core1-<case>`` write 1, in
``build/top/core1/<case>``. The model has no cores, so the two sets of vectors
differ only in that field and expect the same records, decisions and
releases. The vector writer takes the count from ``--cores``. A case builds
its configurations with ``cores`` = 1, and the writer replaces that value in
every ``GLOBAL`` write whose top byte is strobed. A case that sets the field
itself, such as ``throughput_mix``, passes ``cores=False`` to its scenario, is
listed in ``TOP_OWN_CORES_CASES`` and runs once. The case ``list_max`` runs
at one core on the build with two list paths.

A fourth build into ``build/top_list1/obj`` sets ``LIST_MAX`` to 1, the
smallest value that ``plw_top`` takes. The cases of ``TOP_LIST1_CASES``
(``e2e_list1`` and ``list_max``) run on it at two cores as
``make test-top-list1-<case>``, from vectors that the model writes for one
list path into ``build/top_list1/vectors``. Its C++ is compiled at ``-O0``,
because the build is then shorter by more than the runs are longer. With
coverage, two Verilator jobs and an empty ccache, ``make top-list1-bin`` took
49 s at ``-O0`` against 101 s at ``-Os``, and the two cases ran for 16 s
against 3 s.

.. list-table::
   :header-rows: 1

   * - Component
     - Behaviour
   * - APB driver
     - APB4 master that tracks ``INT_ENABLE``, ``RING_BASE``, ``RING_SIZE``
       and accepted pushes, with back-to-back transfers, random ``PPROT`` and
       random ``PWDATA`` on reads. Every transfer must complete without wait
       states, except a ``CTRL`` write with ``COMMIT`` set that is not
       refused, which may take up to 16. A transfer whose setup phase fell in
       reset must take exactly one wait state more, counted from the first
       cycle after the internal reset. Each test prints the most wait states
       that a commit took
   * - Demodulator
     - LLR buffer of 1,024 beats of 128 bits with a read latency of two cycles
       (three on the parameter build) and random data in each cycle without a read. The image of an occasion
       is written only after all earlier images that overlap it have been
       released, and a released region is overwritten with random data. A read
       of a beat that holds no occasion waiting for its release fails
   * - AXI slave
     - memory with random stalls on AW, W and B, B responses held back until
       a chosen number are outstanding, and ``SLVERR`` or ``DECERR`` on chosen
       bursts. A failed burst writes a poison pattern into its slot. A burst
       whose address lies outside the ring that ``RING_BASE`` and
       ``RING_SIZE`` set up fails. At each reset and at the end of the case,
       the bursts accepted since the previous reset must number exactly the
       expected records of that stretch plus the error responses placed in
       it, because each failed burst is written once more after the clear.
       Every placed error response must have been given. A stretch whose
       expected outputs a reset may cut short must take no more bursts than
       that
   * - Power controller
     - random ``ready``, always ready, or ``ready`` held low
   * - Software
     - polls ``LLR_RELEASE`` and ``RING_WR_PTR``, reads new records from the
       AXI memory, checks them and advances ``RING_RD_PTR``. Reading can stop
       for a set number of cycles to fill the ring. After the last step of the
       program, polling goes on to the end of the case, also where the program
       stopped it
   * - Scoreboard
     - compares each record (eight words), each accepted power decision and
       each release tag in order with the expected files, and counts the
       records that match each named side of a sweep
   * - Interrupt monitor
     - on each ``INT_STATUS`` read, ``irq_o`` must equal
       ``INT_STATUS & INT_ENABLE`` being non-zero in the setup phase of the
       read, in its access phase or one cycle later. The setup phase counts
       because the block decodes the read there, so its data can be a cycle
       older than ``irq_o`` in the access phase
   * - Watchdog
     - fails the test when no program step completes and no output arrives
       for a set number of cycles (200,000 unless the case sets another)
   * - Core epoch check
     - every context handed to core 1 must belong to a command of an epoch
       with ``GLOBAL.CORES`` = 2 (see Core of each trial below)

The concurrent assertions, all with the prefix ``plw_``, check that no port is
active while the block is in reset (from the first rising edge in reset until
two rising edges after ``rst_ni`` rises), with ``PREADY``, ``PSLVERR``,
``llr_req_o.en``, the AW and W valids, ``BREADY``, the power decision valid
and ``irq_o`` all low. Over the same cycles, the testbench probes by name the
handshakes between the units inside ``plw_top`` and requires all of them to be
low. These are the valid and ready of the queue, candidate, occasion, fetch
trial, descrambler trial and beat, rate recovery trial and beat, merged
outcome, item and record handshakes, the four context valids and releases,
the abort request and the decoder abort, and the LLR release, trial done,
trial hit, wake decision, ring full, occasion done, ring reset and error clear
strobes. For each core they are the context valid and release, the outcome
valid and ready, the context and CRC interleaver read enables, the sorter
input and output valids and the CRC start, event valid, event ready and
result valid. Each test prints how many
reset cycles it checked.

The assertions also check that control outputs are always known, that AW, W
and the power decision hold their payload while valid and not accepted, that
each burst is one 64-byte aligned 8-beat INCR burst with ID 0 and all strobes
set, and that the APB response is known. The AXI slave also checks
``WLAST`` and that no more than four bursts are outstanding.

A checker (``dv/top/plw_tb_clock_gate.sv``) holds the decoder clock gate to the
rule in Decoder clock of the *Plaster-WUS interface specification* in each
cycle of all cases. It probes the gate enable, the gated clock, both context
valids, the busy flag and outcome valid of the decoder and the decoder abort.
It follows ``CLK_CTRL`` from the APB writes at the port and sees
``test_enable_i``, which the testbench drives. The rule opens the gate in
reset, while ``test_enable_i`` is high, while ``FORCE_CLOCK`` is set, while the
decoder has work and for the ``HOLDOFF`` cycles sampled in the last cycle with
work, and it closes the gate otherwise. The gated clock must give exactly one
rising edge in a cycle in which the rule opens the gate and none in any other.
The probed enable is the enable pin of the gate cell. Because ``test_enable_i``
reaches the cell at a separate test input, the enable must follow the same rule
without the ``test_enable_i`` term.

While the enable is low, the sorter valids, the CRC start and event valids, the
context and CRC interleaver read enables and the context releases must all be
low. The CRC result valid is left out of that list, because it stays high after
a decode that ran to its end until the next trial starts, and the decoder reads
it only while it waits for a result.

The checker also notes whether the decoder had work, leaving out the abort
itself, in the cycle in which a ``CTRL`` write with ``ABORT`` completes. The
``abortwork`` step of a program checks it, which tells whether a trial of the
aborted command was still in the front or already in the decoder.

The checker counts open, closed and forced cycles, closings, closings at the
end of a hold-off, hold-offs cut short by new work and ``HOLDOFF`` writes
during a hold-off. Out of reset it also counts the cycles with
``test_enable_i`` high in which the decoder is idle and in which it has work,
the cycles in which ``test_enable_i`` alone holds the gate open, and the
changes of ``test_enable_i`` in cycles in which the decoder has work. Each case
prints the totals at its end. A case that drives ``test_enable_i`` high fails
when either the idle or the busy count is zero. All cases except
``clock_scan`` hold ``test_enable_i`` low.

Because releases are polled, only their count and the newest tag are visible
when several come between two polls. The scoreboard therefore advances over
the expected releases by the count and checks the newest tag.

Core of each trial
~~~~~~~~~~~~~~~~~~

Decodes start in issue order (see Trial order and dispositions in the
*Plaster-WUS interface specification*), so the n-th context handed to any
core since the last reset is trial n of the segment. From ``trials.txt`` the
testbench knows which commands trial n can belong to, and a context that
core 1 is handed must have at least one of them in an epoch with
``GLOBAL.CORES`` = 2. Each failing hand-over counts as one failed check, and
each case prints how many hand-overs to core 1 it checked. Passing
hand-overs are not counted, so the check counts given here are unchanged by
it. The check runs in every case on the RTL, and not on a netlist. Where a
command has no aborted or untried wake-up candidate, its trials are known
exactly. ``make test-top-cores_switch`` checks 8 hand-overs to core 1 and
``make test-top-cores_commit`` 51, all of commands with exact counts.

Test cases
----------

The cases run in the order of the table. Each case prints its progress and
ends with ``N passed, N failed``, and its make target fails on any mismatch,
watchdog expiry or assertion.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
     - Review findings
   * - ``registers``
     - reset value and read-back of every register, byte strobes, ``PSLVERR``
       on unmapped addresses and read-only registers, every configuration
       check code and index with its interrupt, passing commits at the limits
       of the checks, of a non-interleaved CORESET with ``SHIFT_INDEX`` 300
       and of an interleaved CORESET of 4 groups at duration 3 with bundle
       size 3 and interleaver size 6, a push in the first cycle after reset,
       ``INT_STATUS`` write-one-to-clear with ``irq_o``, ``RING_BASE`` and
       ``RING_SIZE`` refused while the writer is busy
     -
   * - ``commit_order``
     - commands pushed before and after a commit decoded with the old and new
       payload sizes, shadow writes right after a commit kept out of it, a
       commit into a full queue and a second commit refused, a pending commit
       reported before a failing check, a push to a full queue dropped
     - R2
   * - ``e2e_list1``
     - list size 1 end to end: every aggregation level, payloads of 12, 25,
       40, 57, 70, 99, 128 and 140 bits, common and UE-specific sets,
       non-interleaved and interleaved CORESETs of duration 1 to 3,
       UE-specific scrambling, five RNTIs, noise-only candidates, candidates
       that wrap the CORESET end, candidates shared by two sets, two payload
       sizes on one CCE set, infeasible candidates, a buffer region reused
       after its release
     - R1
   * - ``traffic``
     - reset during a decode followed by a push in the first cycle after
       reset, AXI stalls on every channel, the ring full over several
       occasions while the demodulator waits for releases, an error response
       in the middle of four outstanding bursts and a decode error on a
       summary, both replayed after ``AXI_ERROR_CLEAR``
     - R8, R9
   * - ``list_sizes``
     - list sizes 2, 4 and 8 at high and low SNR, a configuration change
       committed while an occasion decodes
     - R1
   * - ``wake_modes``
     - budget learning, two occasions per window with the 2_6 DCI in the
       second, back-to-back windows, a normal candidate merged with a 2_6
       candidate, 2_0 and 2_6 on one size class with an SFI-RNTI hit, a
       commit changing the 2_6 set while a 2_6 trial is in flight, the
       decision queue full while the power controller holds ``ready`` low,
       default decisions with and without wake-up
     - R3, R5, R6, R7, R9, R10
   * - ``abort``
     - abort of a command whose list is built, abort in the middle of a
       decode, abort of an absent tag. Then four commands of 22 noise decodes,
       each aborted 0, 1,500, 3,000 and 4,500 cycles after its first LLR read
       between two reads of ``CNT_TRIALS``, 2 cycles before and 4 cycles after
       the abort, counted from a read before the push. The summary must show
       a number of returned decodes that lies between the two counts, or the
       abort missed when the second count shows every decode returned. The
       commands reach different points at one core and at two
     - X5
   * - ``abort_shared``
     - three command errors fill a one-slot ring that nobody reads and the
       stages behind it. Then a command error and a command of 22 decodes
       with two DCIs share a tag, and the abort of that tag must leave the
       younger command to be decoded and reported in full
     -
   * - ``abort_twice``
     - three command errors fill a one-slot ring that nobody reads and the
       two places behind it, and then two commands of 22 decodes share a
       tag. The first abort of the tag reaches the older command at any
       point of its run. A second abort 3,000 cycles later, while the older
       summary finds no room, must leave the younger command to be decoded
       and reported in full
     -
   * - ``abort_twice_made``
     - two command errors fill a one-slot ring that nobody reads and one of
       the two places behind it. A command of 22 decodes is aborted at any
       point of its run, or not at all if its summary comes first. After its
       LLR release, a younger command of 22 decodes with the same tag is
       pushed. The abort of the tag, written after the first LLR read of the
       younger command, must abort it, because the older summary is made
       and the younger one finds no room
     -
   * - ``abort_flushed``
     - two commands of 22 decodes and a command flushed in the queue fill a
       one-slot ring that nobody reads and the two places behind it. A
       younger command of 22 decodes shares the tag of the flushed one. The
       abort of the tag, written once ``CNT_TRIALS`` shows all 66 decodes
       done, must pass over the flushed command and abort the younger one,
       whose summary finds no room
     -
   * - ``abort_meet``
     - 63 rounds of two wake-up commands of one window, each with the same
       2_6 DCI at AL4 m = 1 (the fourth try), with the abort of the first
       command placed 1,760, 1,860 to 1,920 and 2,020 cycles after its push,
       one offset per round. ``RING_WR_PTR``, read 800 cycles after the abort,
       tells which outcome the records must show. Either the hit is kept with
       its record and decision and the untried candidate is ``FOUND``, or the
       hit is discarded and the second command decides the window. The first
       round must discard the hit and the last must keep it.
     -
   * - ``abort_window``
     - two aborts of a wake-up command whose window was decided by a wake
       hit, each behind three command errors that fill a one-slot ring that
       nobody reads. The first command has 2_6 candidates only and is
       aborted while the command of 13 normal decodes ahead of it waits for
       its first outcome, so its 2_6 candidates must be ``ABORTED``. The
       second has two normal decodes and is aborted after its LLR release,
       with neither outcome returned, so its 2_6 candidates must be
       ``WINDOW`` and its normal ones ``ABORTED``. ``LLR_RELEASE`` and
       ``CNT_TRIALS``, read before each abort, show the block in that state
     -
   * - ``abort_window_discard``
     - eight rounds, each of a wake-up command that ends its window and is
       aborted while one of its 2_6 tries, an AL8 hit under a budget of two,
       is out. Behind it come a command that reuses the window tag, a window
       without a hit and a window with a hit on the learned placement. The
       abort lands in the fetch of the first try, after that fetch, early and
       late in its decode, in the fetch and in the decode of the second try,
       in the decode of the first try after two normal decodes of the command
       (one a hit), and while a full one-slot ring holds the outcome of the
       first try. The ``abortwork`` step checks in each round whether the
       decoder had work at the abort. The aborted command must send the
       default, and the discarded hit must leave no record, decision or
       history entry. The command that reuses the tag must have its 2_6
       candidates ``WINDOW``, the window without a hit must try all four
       candidates, which shows that the budget does not apply, and the last
       window must hit on its first try
     -
   * - ``abort_window_late``
     - 348 rounds, each of a wake-up command that ends its window and a
       command with 2_6 candidates only that reuses its window tag. The first
       command is aborted while its 2_6 try is out, as in
       ``abort_window_discard``: the first try in its fetch, in rate recovery,
       early and late in its decode, and the second try in its fetch and in
       its decode, each checked with ``abortwork``. The abort of the second
       command follows 3 cycles to 1,600 cycles later, one offset per round,
       cycle by cycle across the place where it gets ``WINDOW``. Its summary
       may show its candidates ``ABORTED``, show them ``WINDOW`` with status
       ``ABORTED``, or show the abort missed, and every other record,
       decision and release must be as the model gives. Each sweep must show
       at least one summary with ``ABORTED`` candidates and one with
       ``WINDOW`` candidates
     - R23
   * - ``abort_window_behind``
     - 166 rounds of the two commands of ``abort_window_late`` in three more
       sweeps. In the first, a one-slot ring that nobody reads holds the
       outcome of the first try, a hit, when the first command is aborted,
       and the reader starts again after the abort. In the second, the first
       command also has two normal decodes, one of them a hit, and is aborted
       in the decode of its first try, 300 cycles after the second normal
       outcome. In the third, the second of those normal decodes is the hit,
       and the command is aborted 10 cycles after the first normal outcome,
       while the hit decodes. The try then waits in the front with one core
       and decodes in the other core with two. With two cores the hit starts
       about 45 cycles after the first normal decode, so a longer wait can
       let its outcome reach the disposition table ahead of the abort, and
       the ``CNT_TRIALS`` read at the end of each round fails if it does.
       The abort of the second command follows 3 to 1,600 cycles later, one
       offset per round. Behind the ring it is placed by a wait with the
       reader running, and it can land a few cycles late when a ring read
       holds the bus. Each round
       accepts the three summaries of ``abort_window_late``, and each sweep
       must show both sides
     - R23
   * - ``abort_window_reuse``
     - 214 rounds in two sweeps, each round from reset, in which the command
       that reuses the window tag also has two normal decodes of noise. The
       first command is aborted with its first try in its fetch or early in
       its decode, and the abort of the second follows 5 to 1,780 cycles
       later. ``CNT_TRIALS`` is read 2 cycles before and 4 cycles after that
       abort. A summary whose normal decodes show k outcomes is accepted only
       where k lies between the two reads, which with two cores can differ
       by two. A summary with ``ABORTED`` 2_6
       candidates needs a normal outcome still to come, and a missed abort
       needs both outcomes returned or none, because the summary is made
       after the last outcome and the list may not be built before the first.
       Each sweep must show at least one summary with ``ABORTED`` 2_6
       candidates and one with ``WINDOW`` candidates or a missed abort
     - R23
   * - ``flush``
     - flush with a commit marker in the queue while the block is stalled
     -
   * - ``flush_pop``
     - 45 rounds of four commands of one decode each, pushed back to back,
       with a flush placed 24 to 68 cycles after the last push, one offset
       per round, so that the flush lands before, in and after the cycle in
       which the third command leaves the queue. ``QUEUE_STATUS`` is read two
       cycles before and two cycles after the flush. The third command must
       be flushed when it was still queued after the flush and must run as
       usual when it had left before it, and either outcome is accepted in
       between. The fourth is always flushed.
     -
   * - ``limits``
     - a common set of 10 and two UE-specific sets of 30 on one CORESET
       accepted at commit and decoded per occasion, the over-limit mask, every
       command error code, the buffer footprint at its limit, ten common sets
       of one CORESET merged to seven decodes, the raw limit
     - R4, R14
   * - ``largest_occasion``
     - two common sets of 8, 8, 8 and 8 candidates at levels 1 to 8 on a
       45-group, 3-symbol CORESET, the first over two size classes, so that
       the second set repeats its first class: two occasions of exactly 96
       candidates and 64 decodes decoded at list size 2 with DCIs on the
       first and the last decode, and the commands with 97 candidates, with
       65 decodes, and with both, refused with ``RAW_LIMIT``,
       ``CANDIDATE_LIMIT`` and ``RAW_LIMIT``
     -
   * - ``two_paths``
     - one payload sent under two RNTIs that differ in one bit, in RNTI
       entries 2 and 5 of the candidate, with small soft bits where the two
       codewords differ, so that two list paths pass the CRC. At list sizes 2
       and 8, list index 0 passes for the lower entry on two candidates and
       for the higher entry on two others, and each candidate must give one
       DCI record with the entry, RNTI value and metric of list index 0
     -
   * - ``throughput``
     - 32 decodes with A = 140 at aggregation level 16 and list size 8, every
       one a hit, in four commands over one LLR region, because the
       candidates of a command can occupy only the eight AL16 positions of a
       135-CCE CORESET without merging. From the push of the first command to
       the last record accepted by AXI against the 46,080-cycle target, and
       the longest decode in a core against 1,250 cycles
     - R11, R12
   * - ``throughput_cores``
     - at ``GLOBAL.CORES`` = 2, 64 such decodes in eight commands against the
       46,080-cycle target and the longest decode against 1,250 cycles. Then
       64 decodes of noise at the same code and list size 1, which stop
       early, so that the cores take contexts faster than the front fills
       them, in eight commands each pushed into an idle block. At least 16
       intervals between two filled contexts with a context free throughout
       must be measured, and none may exceed 534 cycles. The front does not
       depend on the list size
     -
   * - ``throughput_mix``
     - 16 commands of a UE-specific set whose four cell entries give an AL2
       candidate of 12 bits, an AL16 candidate of 140 bits, an AL2 and an
       AL16 candidate in turn, each with a DCI, at list size 8: 64 decodes,
       short and worst in turn, run at ``GLOBAL.CORES`` = 1 and then at 2 on
       the same build. The cycles at two cores must be at most 55 % of those
       at one core
     -
   * - ``wake_steady``
     - mean decodes per wake-up occasion over 24 windows with the 2_6 DCI
       always at the same placement, against the target of 1.3, and
       ``CNT_TRIALS`` at the end against the model's count of decodes
     - R6
   * - ``wake_steady_noisy``
     - the steady pattern over AWGN for 16 windows, two of them at an SNR low
       enough that the 2_6 DCI is missed and the window closes with the
       default, with every decode count, record and decision compared with the
       model, so that the wake-up statistics of the model stand for the RTL
     - R6, R13
   * - ``wake_history``
     - a commit that changes only the PS-RNTI value clears the wake-up
       history, after which the next budget-limited window searches in full
       and finds a moved placement
     - R5
   * - ``wake_stall``
     - three stalls of a power controller that holds ``ready`` low once four
       decisions fill the decision queue. First, the last command of a
       window has no 2_6 candidate and waits with its default, with two
       normal commands and a wake-up command queued behind it. Then a
       command with a normal DCI and a 2_6 DCI waits with the default for
       the undecided window it closes, and last, the same kind of command
       waits with its first try. 8,000 cycles after the last record the
       waiting command may make, ``RING_WR_PTR``, ``CNT_TRIALS``,
       ``CNT_DECISIONS`` and ``LLR_RELEASE`` must show its normal decodes
       and their DCI records made, its release made only in the first
       stall, and its summary, its tries and all decodes of later commands
       not started. Once ``ready`` is random again, every record, decision
       and release must follow as the model gives them
     - R18
   * - ``cover_dispositions``
     - at list sizes 1, 2, 4 and 8 in turn: every disposition, a full
       search that finds the 2_6 DCI, a learned placement tried first, a
       budget-limited window ending in the default, a DCI scrambled with an
       RNTI that passes every early CRC check and fails at the end, an abort
       of a built list, an abort among the 2_6 tries, and interleaved
       CORESETs of every duration and bundle size
     -
   * - ``cover_queue``
     - flush with an empty queue, with commands only and with a full queue,
       abort of a command whose one decode is in flight, a window closed by
       a new window tag with the default decision, an abort among the 2_6
       tries with the next command of the window queued behind it, a
       decoder clock hold-off of eight cycles
     -
   * - ``cover_payloads``
     - every payload size from 12 to 140 bits decoded once at list size 1
     -
   * - ``shortened_noisy``
     - two occasions of four AL1 candidates with A = 40 (K = 64, N = 128,
       E = 108, shortened) at list size 8, decoded at a noise sigma of 0.8
       and an LLR scale of 16. On two candidates of each occasion the vector
       writer sends soft bits whose model outcome changes when buffer
       position E holds 0 instead of +127, so that a wrong shortening fill
       shows in the records. It stops with an error when 600 noise draws give
       no such candidate
     -
   * - ``clock_gating``
     - occasions with idle gaps between them under every ``CLK_CTRL``
       setting: gating off, gating with no hold-off, with a hold-off of 3
       cycles and of 255 cycles (occasions pushed back to back, so that new
       work arrives within the hold-off, and far apart, so that it runs out),
       ``FORCE_CLOCK`` set and cleared while the decoder is idle,
       ``HOLDOFF`` lowered while a hold-off runs, and a reset with the clock
       forced on. Every record comes from the model, and after each setting
       the counts of the checker must show the gate closing, closing after a
       hold-off, reopening within one, or held open by ``FORCE_CLOCK``
     -
   * - ``clock_scan``
     - ``test_enable_i`` high before any configuration, then through
       occasions with idle gaps under gating with no hold-off, with hold-offs
       of 3 and 255 cycles and with ``FORCE_CLOCK`` set. It is then lowered
       in an idle gap with no hold-off, so that the gate closes at once,
       raised while the gate is closed and lowered again during a hold-off
       of 255 cycles, raised and lowered while occasions decode, and held
       high through a reset with the clock forced on. Three occasions with
       ``test_enable_i`` low and a hold-off of 3 cycles end the case. Every
       record and decision comes from the model, and after each stretch the
       counts of the checker must show ``test_enable_i`` high in idle and busy
       cycles, the gate held open by it alone, and its changes while the
       decoder has work
     -
   * - ``ctrl_bits``
     - every subset of ``FLUSH``, ``COMMIT``, ``ABORT`` and
       ``AXI_ERROR_CLEAR`` in one ``CTRL`` write, each at a moment when every
       bit has an effect: the writer halted by ``SLVERR``, one command
       decoding, the abort target with its list built, two commands queued
       and a changed shadow. Then the same write with a commit already
       pending, a commit into the pending state with the abort only, and a
       shadow that fails its check, so that the other bits act beside a
       refused commit. A command pushed after each write shows whether the
       commit took effect. The case also aborts a tag that two commands
       share, with the list of the older one built and with the older one
       decoding. It aborts a command whose first decode hit, after its DCI
       record was written and while the writer was halted, and a decode that
       would hit. It aborts the last wake-up command of an undecided window,
       a wake-up command in the middle of its window and one during its 2_6
       tries
     -
   * - ``wake_commit``
     - 17 commits, each followed by a budget-limited window whose 2_6 DCI is
       found only when the commit cleared the wake-up history. The commits
       that clear it change ``DEFAULT_WAKE``, the ``PS_RNTI`` flag or the
       value of a disabled flagged RNTI entry, or a disabled or enabled set
       whose ``WAKE_UP`` bit is set before or after. The commits that keep it
       repeat the configuration or change the list size, the C-RNTI, another
       RNTI value, the dormancy bits and wake position of the 2_6 class, a
       normal set, a disabled CORESET or a disabled normal set. The case
       checks each decision of the model against this list
     - R5
   * - ``wake_order``
     - try order from the history: four entries filled and the oldest
       evicted by a fifth hit, a hit in the middle moved to the front
       without losing the oldest entry, the candidates of both size classes
       tried for one entry, a hit on a candidate merged from two wake-up sets
       entered under the lower set and not matched by the candidates of the
       higher set alone, a budget of two counted in candidates, per command
       in a window of two commands, and 20 windows with placements drawn
       from five keys
     - R6
   * - ``wake_window``
     - a window closed by a new tag, with ``DEFAULT_WAKE`` changed by a
       commit in between, in both directions, so that the default comes from
       the configuration of the command with the new tag. Two command errors
       that close a window by a new tag and end their own with
       ``WINDOW_LAST``. A normal command with another window tag and a
       command with ``WAKE_OCCASION`` under a disabled wake-up mode, which
       leave an open window alone. Flushed wake-up commands with a new tag,
       with ``WINDOW_LAST`` and with a command error, after which the open
       window is decided by its 2_6 DCI with no default sent
     -
   * - ``epoch_wrap``
     - 512 commits, 508 of them followed by a command error, so that the
       epoch wraps twice and the release count and ``CNT_OCCASIONS`` pass
       255. The history is cleared by a commit that takes effect as epoch
       255, and hits of epoch 0 must enter it. A commit that clears the
       history takes effect as epoch 0 while a 2_6 try of epoch 255 is
       decoding, and that hit must not enter it. Records, ``STATUS`` and the
       counters are compared across both wraps
     - R5
   * - ``command_checks``
     - 15 commands that each fail two or more command checks, with the
       code of the first in the order of the specification in the summary,
       and a command in the last slot of the frame whose footprint ends at
       the end of the buffer. Then three writes of ``CMD_PUSH`` that push
       nothing, because ``PUSH`` is 0 or its byte strobe is low
     -
   * - ``ring_wrap``
     - 65,500 command errors through a ring of 64 slots, then the reader
       stopped and ``SLVERR`` on the burst of the slot with pointer value
       0xFFFF. After ``AXI_ERROR_CLEAR`` the replay and the following records
       wrap ``RING_WR_PTR`` to 0 and fill the ring, so that the writer waits
       with its pointer wrapped and the read pointer not. The reader then
       reads across the wrap. The case simulates about 1.2 million cycles,
       and ``make test-top-ring_wrap`` took 3 minutes on the shared machine
     -
   * - ``axi_errors``
     - command errors through a ring of 8 slots with four responses held
       back: ``SLVERR`` and ``DECERR`` on the second and fourth of four
       outstanding bursts, after which ``RING_WR_PTR`` stops at the first
       failed slot and both failed records, and only those, are written
       again after ``AXI_ERROR_CLEAR``. A rewrite that fails again and halts
       the writer on the same slot. A failed burst on the last free slot of
       a full ring, with the clear before and after the reader frees a slot.
       ``AXI_ERROR.INDEX`` may show either failed slot of the first pair,
       because the specification names only one
     - R8
   * - ``config_checks``
     - 15 failing commits on a configuration whose CORESET, set, class and
       RNTI entry indices differ, so that ``CFG_ERROR.INDEX`` shows which
       kind of entry a check reports: the index of codes 3, 6 and 8 to 14
       away from 0, two entries failing one check, two checks failing
       at once in the order of the table, and a flagged PS-RNTI entry that is
       disabled. Then three commits that pass with bad fields in a class that
       only a disabled set monitors, dormancy bits on a class of no wake-up
       set and fields that end on the payload, and a decode on each of the
       three CORESETs
     -
   * - ``wake_queue_full``
     - two rounds in which the power controller holds ``ready`` low until
       four decisions fill the queue. Behind them wait the default of a
       command error that closes a window with ``WINDOW_LAST``, a normal
       command and a wake-up command with a normal decode, and the default of
       a window closed by a new tag. Every decision, record and counter comes
       from the model
     -
   * - ``reset_access``
     - resets during which the next APB access starts, so that its setup
       phase falls in the first whole cycle with ``rst_ni`` low, in the
       middle of the reset, in the first cycle of the internal reset after
       ``rst_ni`` rises and in its last cycle: a read of ``ID``, a write of
       ``INT_ENABLE``, a push, an unmapped write, a commit that fails its
       check and a ring write, each with its data, ``PSLVERR``, side effect
       and one wait state. Then a reset during a decode with a push started
       in it
     -
   * - ``wake_stall_overflow``
     - two stalls of a power controller that holds ``ready`` low once four
       decisions fill the decision queue. In the first, a command waits with
       its first try, and in the second, after a reset, a command waits with
       the default of the window it closes. Command errors take the places
       that the block has behind the waiting command, and seven occasions
       then fill the occasion queue: two with a normal DCI, a budget-limited
       window decided by a hit in its second command, a window decided in its
       first command and a window closed by the default. On the parameter
       build, three occasions fill it, one with a normal DCI and the two of
       the budget-limited window. A wake-up command
       with a 2_6 DCI and a normal DCI in its region is pushed into the full
       queue and must get ``PSLVERR``, ``QUEUE_OVERFLOW`` and the interrupt,
       with the block still held where it was. Once ``ready`` is random
       again, every record, decision and release must follow as the model
       gives them, with nothing of the refused command, and ``CNT_TRIALS``,
       ``CNT_HITS`` and ``CNT_DECISIONS`` must match the model. A further
       command of the window of the refused command must then find it
       undecided and close it with the default
     - R18
   * - ``interrupt_events``
     - three interrupt events. With a ring of one slot and the reader
       stopped, the second of two summaries waits, and ``RING_FULL`` cleared
       during the wait must read 0 a hundred cycles later with ``irq_o`` low,
       stay 0 once the reader frees the slot and be set again by the next
       wait. On a ring of 8 slots with four responses held back, ``SLVERR``
       on the first of four summaries must leave ``RING_WR_PTR`` at the failed
       slot and ``OCC_DONE`` clear, although the other three are answered
       OKAY, until ``AXI_ERROR_CLEAR`` lets the pointer pass them. A commit
       into a full queue, after ``INT_STATUS`` was cleared, must get
       ``PSLVERR`` and set ``QUEUE_OVERFLOW`` and ``irq_o`` with
       ``CFG_ERROR`` kept at the code of an earlier failed check. The model
       predicts every value except ``RING_FULL``, which the case takes from
       the rule of the report ring
     -
   * - ``common_scrambling``
     - common and UE-specific sets on two CORESETs that have scrambling IDs
       of their own, one of them the cell ID plus 1,024, with DCIs on common
       candidates of both, so that a common set must scramble with
       ``SCRAMBLING_ID`` and n_RNTI = 0
     -
   * - ``crnti_zero``
     - UE-specific candidates of a CORESET that is not interleaved and of an
       interleaved one at a C-RNTI of 0, so that Y is 0 in every slot and the
       fold of the hashing product meets equal halves
     -
   * - ``ring_offset``
     - a ring of 8 slots whose ``RING_BASE`` is 64-byte aligned but not a
       multiple of the ring size, so that each slot address needs a carry
       into the base, and 18 records that wrap it twice
     -
   * - ``config_checks_cells``
     - each commit refusal of the cell table, the cross-carrier entries, the
       carrier indicator, the core count and the cross-carrier entries of a
       wake-up set (``CFG_ERROR`` codes 16 to 23) with its index and
       interrupt, code 14 on a class that only the cross-carrier entry of a
       wake-up set names, ahead of code 23, the passing commits at their
       limits, and decodes on every cell under the configuration kept in force
     - X2, X6
   * - ``command_checks_cells``
     - the command check of the cell mask (empty, or naming an entry that is
       not configured) in its place in the check order, the raw and decode
       limits counted over cells, and a command with cell 3 before and after
       the commit that configures it. Three more commits then leave entry 1,
       2 and 3 unconfigured in turn, and a cell mask of that entry alone and
       one with entry 0 as well must each be refused with code 8.
       ``make test-top-command_checks_cells`` passes 427 checks (428 at
       one core)
     - X1
   * - ``cell_duplicates``
     - candidates of two cells on one CCE set with equal payload sizes in
       different classes decoded once, with one record carrying both cell
       bits, the AL16 candidates of three and then four cells on CCE 0
       decoded once, and 2_0 and 2_6 of one size kept apart in a wake-up
       occasion
     - X3
   * - ``cell_merge_all``
     - the AL16 candidates of three and of four scheduled cells, all classes
       of one size and each with a carrier indicator, merged into one decode,
       with a carrier indicator that matches a cell of the mask, the
       scheduling cell's indicator while that cell is left out, and one that
       matches no cell
     - X3
   * - ``cell_left_out``
     - a configured cell left out of the command's cell mask still sets
       M_s,max, so the other cells' candidates do not move
     - X4
   * - ``cell_wrap``
     - candidates that the n_CI term pushes across the end of the CORESET
     - X4
   * - ``cell_mmax``
     - M_s,max taken from a scheduled cell, moving the scheduling cell's own
       candidates
     - X4
   * - ``cell_cif``
     - the carrier indicator read from the payload where the class has one,
       and the mismatch flag when it names no n_CI of the candidate's cells
     - X3
   * - ``cell_cif_positions``
     - carrier indicators at bits 137 to 139 of a 140-bit payload, across
       the words of the payload in the record (bits 62 to 64, 63 to 65 at
       the end of a 66-bit payload, and 126 to 128) and at bit 0 of a 12-bit
       payload, one DCI per cell on AL8 decodes that do not merge, each
       with the mismatch flag against its own cell. ``make
       test-top-cell_cif_positions`` passes 267 checks (269 at one core)
     - X3
   * - ``cell_cif_merged``
     - the AL16 candidates of two to three cells of one payload size merged
       into the decode of the lowest cell in the mask, whose class alone
       gives the carrier indicator: no indicator where that class has none
       and a later class has one, the indicator at the position of the kept
       class where both have one at different positions, and the mismatch
       flag against every cell of the merged mask. The payload bits at the
       position that the kept class does not use differ from those it uses.
       ``make test-top-cell_cif_merged`` passes 282 checks (283 at one core)
     - X3
   * - ``cell_scrambling``
     - a common and a UE-specific set of two cells with one payload size on
       the AL8 and AL16 CCE sets of a 16-CCE CORESET. On a CORESET with a
       scrambling ID of its own, the common and the UE-specific candidates
       on one CCE set are decoded apart and only the cells of the
       UE-specific set merge, and a C-RNTI DCI beside an SI DCI is found on
       each kind. On a CORESET without one, every candidate on a CCE set
       merges into the common one, which finds the C-RNTI DCI with the RNTI
       set it absorbed. ``make test-top-cell_scrambling`` passes 271 checks
       at both core counts
     - X3
   * - ``dup_wake_order``
     - a 2_0 set on one class, a 2_6 set on a second class and a normal set
       on the second class, with one payload size, on one AL8 CCE set. In a
       wake-up occasion, the normal candidate merges into the 2_0 decode,
       the first earlier one that the rule allows, and not into the 2_6
       decode of its own class, which stays a wake-up candidate: a DCI of
       the normal set is found on the 2_0 decode, a 2_6 DCI decides its
       window, and an SFI DCI leaves its window to the default. Outside a
       wake-up occasion all three merge into one decode. ``make
       test-top-dup_wake_order`` passes 270 checks (273 at one core)
     - X3
   * - ``cell_unconfigured``
     - cross-carrier entries 2 and 3 of a set with ``CONFIGURED`` clear and
       counts and classes set, under cell masks that name their cells
       (which the cell table configures): no candidates of theirs, the
       candidates of entries 0 and 1 at the places they have with the two
       entries cleared, and DCIs found at AL4 places that entry 2 would move
       if it counted toward M_max. Entry 3 would take the command past the
       raw limit. ``make test-top-cell_unconfigured`` passes 267 checks (268
       at one core)
     - X4
   * - ``cell_split``
     - one occasion of four cells over the decode limit, split over two
       commands with disjoint cell masks over one LLR region, which stays
       claimed until the second command is released
     - X1
   * - ``dup_commands``
     - candidates that would merge in one command, decoded in each of two
       commands over one LLR region: the AL4 candidates of two cells, which
       share their CCE sets, pushed as one command per cell, two common sets
       with the same candidates pushed as one command per set, and one
       command of both cells pushed twice. Each command of a pair finds the
       DCI that both can decode, and the second also finds one that only its
       own RNTI set decodes. The repeated command finds both DCIs each time.
       The same cells and sets in one command give one decode per CCE set,
       and the two decodes find both DCIs. ``make
       test-top-dup_commands`` passes 305 checks (309 at one core)
     - X1
   * - ``size_classes_many``
     - eleven size classes in use in one occasion, each with a DCI found
     - X2
   * - ``cores_order``
     - short trials in core 1 that finish before a long one in core 0 and
       leave after it, in issue order
     - X5
   * - ``cores_abort``
     - an abort of a command whose trials wait in a context, run in both
       cores and wait in the merge, beside a trial of another command. In two
       more rounds the aborted command has one worst trial (140 bits, AL16,
       list size 8), which decodes in core 1 while the worst trial of the
       command ahead decodes in core 0. At two cores the ``abortend`` step
       requires the decode in core 1 to end within the abort bound of 16
       cycles, where it would otherwise run for about 1,068.
       ``make test-top-cores_abort`` passes 572 checks (571 at one core,
       which has no ``abortend`` step)
     - X5
   * - ``cores_backup``
     - a full ring, a held power decision and both at once backing up the
       merge, both cores and the contexts, with nothing dropped
     - X5
   * - ``cores_reset``
     - reset with both cores decoding, and a push, a read and an access
       whose setup phase falls in the last reset cycle, then decodes as before
     - X5
   * - ``cores_commit``
     - commits that change the core count and the cell table with trials in
       flight
     - X5
   * - ``cores_wake``
     - a wake-up try in one core while normal trials run in the other, with
       and without a budget after a decided window
     - X5
   * - ``cores_switch``
     - a commit of two cores that takes effect while the eight decodes of a
       one-core command are outstanding (``CNT_TRIALS`` read just after it
       shows none returned), and a commit of one core that takes effect
       while a two-core command decodes, with a one-core command behind it.
       Each command has four worst trials with DCIs. Core 1 must be handed
       no context of the first command and none after the two-core command
       has returned its last outcome, and both cores must take trials of the
       two-core commands. The case relies on the commit marker leaving the
       queue while the command ahead decodes, which the ``CNT_TRIALS`` reads
       confirm. ``make test-top-cores_switch`` passes 310 checks
     - X5
   * - ``cores_limit``
     - commits of ``GLOBAL.CORES`` 0 to 3, each with a payload size of its
       own, against ``DEC_CORES`` of the build: 0 and values above
       ``DEC_CORES`` refused with code 22 and index 0, list size 3 with two
       cores refused with code 1, and the others taken, each followed by a
       decode that shows the configuration in force. On the parameter build,
       where ``DEC_CORES`` is 1, a commit of two cores is refused too.
       ``make test-top-cores_limit`` passes 447 checks and
       ``make test-top-params-cores_limit`` 449
     - X5
   * - ``throughput_cores``
     - 64 worst trials with two cores against the throughput target, the
       longest decode in a core, and the interval of the front
     -
   * - ``throughput_mix``
     - 64 trials alternating the worst trial with an A = 12, AL2 trial, at
       one core and at two on the same build, against the 55 % target
     -
   * - ``list_max``
     - on the builds with ``LIST_MAX`` = 2 and 1: commits of list sizes
       2 × ``LIST_MAX`` and 8 refused with code 1 in ``CFG_ERROR`` and its
       interrupt, the second while list size ``LIST_MAX`` is in force, and
       list size ``LIST_MAX`` accepted and decoded at high and low SNR before
       and after the refused commit
     -

The cases ``e2e_list1``, ``traffic``, ``cover_dispositions``,
``reset_access``, ``wake_modes``, ``commit_order``, ``cover_queue``,
``flush``, ``wake_stall_overflow``, ``wake_queue_full``,
``interrupt_events``, ``throughput``, ``abort`` and ``cores_limit`` also run
on the parameter build, with an LLR read latency of 3 cycles, at most two
bursts outstanding, AXI ID 5, an occasion queue of four entries and one
decoder core. The
testbench then checks that every burst carries ID 5 and that no more than two
are outstanding, and it answers with ID 5. ``throughput`` shows the release
1.0 target on a block with one core, and ``abort`` places its aborts by the
count of returned decodes there too. Four of the cases take their queue
levels from the depth, and ``interrupt_events`` fills the queue to the depth
before its refused commit. ``commit_order`` fills the queue to three entries,
pushes a fourth and then has a push and a commit refused with ``PSLVERR`` and
``QUEUE_OVERFLOW``. ``cover_queue`` flushes a full queue of four commands,
``flush`` flushes a full queue that holds a commit marker, and
``wake_stall_overflow`` queues three occasions behind its stalls before the
refused push. ``wake_modes`` and ``wake_queue_full`` wait for
``QUEUE_STATUS.LEVEL`` to reach 0 before a push that could find the queue
full, so that their pushes fit a queue of four.

The case ``axi_errors`` is left out of the parameter build, because it
places its error responses by burst number for four bursts outstanding. With
two, its second error falls on the rewrite of the first failed burst, and the
writer rightly halts a second time, which the case does not expect.

To show that the sweeps of ``abort_window_behind`` and
``abort_window_reuse`` can fail, three deliberate test faults were applied one
at a time to copies of the tree, and each sweep was run alone on each copy
with ``make test-top-abort_window_behind`` or
``make test-top-abort_window_reuse``.
None of them is in the repository. The testbench stops at 20 failed checks.

.. list-table:: Deliberate test faults in copies of the abort sweeps
   :header-rows: 1

   * - Fault
     - Change
     - Outcome
   * - ``WINDOW`` after an abort
     - the model gives ``WINDOW`` only to the first 2_6 candidate of a
       command aborted after the place of its first try
     - every sweep fails on the rounds past the crossing (19 records behind
       the ring, 4 in each sweep behind normal decodes, 20 in each sweep of
       ``abort_window_reuse``)
   * - ``ABORTED`` before ``WINDOW``
     - the model gives ``WINDOW`` to the later 2_6 candidates of a command
       aborted before that place
     - every sweep fails on the rounds before the crossing (15, 8 and 8
       records and the side check in ``abort_window_behind``, 20 and 11
       records and the side check in ``abort_window_reuse``)
   * - abort shown as missed
     - from offset 100 on, the second abort of ``abort_window_reuse`` goes to
       a tag that no command carries, as a block that takes every abort
       after ``WINDOW`` as missed would show
     - both sweeps fail (20 checks each), the first at offset 725 with one
       normal outcome returned. With the ``CNT_TRIALS`` conditions removed,
       both pass

The third sweep of ``abort_window_behind`` was changed later, so that the
second normal decode carries the hit and the abort follows the first normal
outcome by 10 cycles. Its figures in the table above were measured before
that change. Two more deliberate test faults were then applied, each to a
copy of the tree whose ``abort_window_behind`` keeps the third sweep alone,
and each copy was run at two cores. On the unchanged tree that sweep alone
passes 1,183 checks.

.. list-table:: Deliberate test faults in copies of the sweep behind one normal outcome
   :header-rows: 1

   * - Fault
     - Change
     - Outcome
   * - abort of decided candidates
     - in the RTL, an abort also turns candidates that already have a
       disposition into ``ABORTED``
     - fails from the first round on (20 checks), because the first normal
       outcome loses its ``EARLY_STOP``
   * - hit taken as returned
     - the case tells the model that two normal outcomes had returned at the
       first abort
     - fails in the first round, where the model expects the DCI record of
       the hit, which the block aborts

To show that ``dup_commands`` fails a block that merges duplicates across
commands, the model in a copy of the tree was changed to take a candidate as
a ``DUPLICATE`` when the previous command had the same CORESET, slot and
``LLR_BASE`` and a decode with the same first CCE, aggregation level, payload
size and scrambling. This is a deliberate test fault, and it is not in the
repository. The vectors of that model were run on the unchanged RTL, which
compares them word for word as it would compare the outputs of such a block
with the true vectors.

.. list-table:: Deliberate test fault in a copy of the model for ``dup_commands``
   :header-rows: 1

   * - Fault
     - Change
     - Outcome
   * - duplicates merged across commands
     - the second command of each pair and of the repeated command gets
       ``DUPLICATE`` for every candidate, no decode and no DCI record, so
       the model expects 16 records in place of 22
     - fails at the summary of the second command of the first pair and on
       every record after it, at two cores (stopped at 20 failed checks) and
       at one core (17 failed checks)

A case on the known-failing list (``TOP_KNOWN_FAILING`` in
``dv/top/test.mk``, with ``params-`` before the name of a case of the
parameter build) runs each time, prints ``known failing case NAME:`` before
its result and does not fail the target. Each such case is listed with its
reason under known issues in the README. The list is empty.

R13 (the statistical targets in CI) is covered by ``make test-stats``, and the
full measurement by ``make stats``, which is described in the document
*Plaster-WUS decoder statistics*.

Measurements
------------

The throughput is measured by ``make test-top-throughput`` (and by
``throughput_cores`` and ``throughput_mix``) from the cycle in which the push
of the first command completes to the cycle of the last OKAY write
response. The start is no later than the first command pop and the end is
later than the acceptance of the last record. The figure is therefore an upper
bound. The mean decodes per wake-up occasion is measured by
``make test-top-wake_steady`` from the decoded counts of the summary records
that the software reads. Both tests print the figure and fail when it misses
the target. ``wake_steady`` also reads ``CNT_TRIALS`` at its end, which must
equal the model's count (27 decodes), so that the decode counts of the
summaries are tied to the counter.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - cycles for 32 worst-case decodes
     - at most 46,080
     - 34,550
     - ``test-top-core1-throughput``
   * - decodes per wake-up occasion, steady pattern
     - at most 1.3
     - 1.125 (27 decodes in 24 occasions)
     - ``test-top-wake_steady``
   * - cycles for 64 worst-case decodes with two cores
     - at most 46,080
     - 34,664
     - ``test-top-throughput_cores``
   * - longest decode in one core
     - at most 1,250
     - 1,068
     - ``test-top-throughput_cores``
   * - longest interval of the front between two filled contexts
     - at most 534
     - 114
     - ``test-top-throughput_cores``
   * - cycles of 64 mixed trials, two cores against one
     - at most 55 %
     - 51.0 % (23,640 against 46,340)
     - ``test-top-throughput_mix``

The measured values are from runs with ``SEED`` 1 on revision ``e71360b``.
The one change of logic since then is the commit check of code 23 in the
register block. The values were not measured again, and the eight-core CI run
of revision ``6a907c4``, which holds that check, passed all six targets. The
32-decode figure is that of
``test-top-core1-throughput``, with one core in use. With two cores the same
32 decodes take 17,544 cycles.

Cover points
------------

The cover points are covergroups in ``dv/top/plw_tb_cover.sv``, which is bound
into the top-level testbench and samples the design by hierarchical reference.
Each bin must be hit by at least one top-level case, unless it is listed with
its reason as a known gap in ``dv/cover/known_gaps.txt``.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
     - Hit by
   * - ``plw_cg_disposition``
     - the nine dispositions crossed with list sizes 1, 2, 4 and 8
     - every candidate of the summary of a command with status OK
     - ``cover_dispositions`` hits all 36, and other cases hit those of the
       list size they run at
   * - ``plw_cg_node``
     - Rate-0, Rate-1, repetition and SPC nodes crossed with the four list
       sizes
     - every node that the decoder of either core dispatches
     - every case that decodes, with ``list_sizes`` and
       ``cover_dispositions`` at every list size
   * - ``plw_cg_level``
     - aggregation levels 1 to 16 crossed with size classes 0, 1, 2, 3 and
       4 to 15
     - every trial issued to the fetch
     - ``e2e_list1``, ``cover_dispositions``, ``cover_payloads``
   * - ``plw_cg_mapping``
     - non-interleaved CORESETs of duration 1, 2 and 3, interleaved ones of
       duration 1 and 2 with bundle size 2 and 6 and of duration 3 with
       bundle size 3 and 6, and interleaver sizes 2, 3 and 6
     - every trial issued to the fetch
     - ``e2e_list1`` (duration 3, bundle size 3), ``traffic``,
       ``cover_dispositions``
   * - ``plw_cg_wake``
     - a try from the history, a try in configured order, ``FOUND``,
       ``BUDGET``, ``WINDOW``, the default at the last command of a window,
       the default for a window closed by a new tag, a try or default
       waiting for room in the decision queue, a history clear, an abort
       while a 2_6 try is out
     - each event in the skip controller
     - ``wake_modes`` (decision wait), ``wake_history`` (history clear),
       ``cover_dispositions`` (abort of a try), ``cover_queue`` (new tag)
   * - ``plw_cg_abort``
     - the aborted command is not in the skip controller, its list is built,
       its normal decodes are being issued, its 2_6 tries are being issued,
       or all its decodes are issued
     - every ``CTRL.ABORT`` write
     - ``abort`` (no match), ``cover_dispositions`` (2_6 tries),
       ``cover_queue`` (all issued)
   * - ``plw_cg_flush``
     - the queue is empty, holds commands only, holds a commit marker, is
       full, or its head leaves in the cycle of the flush
     - every ``CTRL.FLUSH`` write
     - ``flush`` (marker), ``flush_pop`` (head leaving), ``cover_queue``
   * - ``plw_cg_event``
     - the occasion queue full, a refused push, the ring full, ``SLVERR``
       and ``DECERR`` responses, a replayed burst, the decision queue full, a
       reset while the decoder runs, a commit marker leaving the queue while
       the decoder runs (a configuration change in mid-occasion)
     - each event
     - ``commit_order`` (queue), ``traffic`` (ring, AXI, reset),
       ``wake_modes`` (decision queue), ``list_sizes`` (commit)
   * - ``plw_cg_core_order``
     - an outcome of a trial whose epoch uses one core, an outcome at two
       cores with no older trial left in the other core, an outcome of core
       1 while an older trial still decodes in core 0, and the same for core
       0 against core 1
     - each outcome as it appears at a core. Trials are handed to the cores
       in issue order, so an older trial is one handed over earlier
     - ``throughput_mix``, every case at one core
   * - ``plw_cg_merge``
     - a decode that stands for one or several search space sets, and for
       one, two, three or four scheduled cells
     - every trial issued to the fetch
     - ``e2e_list1`` (sets), ``cell_duplicates`` and the random test (two
       cells), ``cell_duplicates`` and ``cell_merge_all`` (three and four
       cells)
   * - ``plw_cg_cfg_error``
     - ``CFG_ERROR`` codes 16 to 23 of the cell table, the cross-carrier
       entries, the carrier indicator, the core count and the wake-up sets
     - every read of ``CFG_ERROR``
     - the directed case of the configuration checks
   * - ``plw_cg_cmd_error``
     - the eight command check codes, ``CELL_MASK`` (8) among them
     - every summary with status ``CMD_ERROR``
     - ``command_checks``, ``limits``, the random test (code 8)

A wake-up decision is never lost to an overrun in this design. The
*Plaster-WUS interface specification* queues up to four decisions and holds a
2_6 try or a default decision until the queue has room. The overrun path is
therefore covered by the ``decision_wait`` and ``decision_queue_full`` bins.

Coverage
--------

You run ``make coverage`` after ``make test``, because it reports the line and
branch coverage of ``rtl/`` and the cover points from the data that
``make test`` leaves behind. Each Verilator build of ``make test`` carries
``--coverage-line --coverage-user``, and each run writes a separate data file
into ``build/cover/data``. With ``verilator_coverage``, the target merges the
newest data of each unit test with a simulation (``test-cand_gen``,
``test-list_dec``, ``test-list_dec-codes``, ``test-rate_recover``,
``test-llr_fetch``, ``test-crc_check``, ``test-formal-sim``), of each top-level
case and of each CI seed of the random test. It then writes an annotated copy
of the sources into ``build/cover/annotate`` and reads the merged database. A
line or branch point counts as hit when any instance of its module hit it.
Points in the testbench are not counted. ``build/cover/uncovered.txt`` lists all points that were not
hit.

The target fails when the line or the branch total of ``rtl/`` is below 90 %,
when a test left no data, only data older than the sources or an empty file
(a run that stopped on an assertion), when a line of the database cannot be
parsed, when an exclusion matches no point, when a file of ``rtl/plw.f``
has no line or branch point at all, or when a cover point bin is not hit and
not listed as a known gap. A file without points would otherwise drop out of
the totals unnoticed. If you build with ``make test COVER=0``,
the build has no instrumentation and ``make coverage`` then fails.

Exclusions are listed in ``dv/cover/exclusions.txt``, one range of lines each
with its reason. They are of three kinds:

* constant functions that set a localparam (``plw_descramble``,
  ``plw_dci_extract_deint``), which run at elaboration and not in
  simulation;
* the case items of two functions of ``plw_llr_fetch_map`` that each end in a
  return, which Verilator 5.052 leaves at zero even when they run;
* the ``default`` items of case statements over a state or a kind that only
  takes its named values.

The same file lists, with the kind ``none``, the eight files of
``rtl/plw.f`` that hold no statement Verilator can count: the five packages,
``plw_ram_1r1w_macro``, ``plw_dec_core`` and ``plw_top``. Verilator 5.052
places no point in a package function. The target fails when one of them
gains a point, so that it is then counted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - lines of ``rtl/`` hit
     - at least 90 %
     - 99.9 % (1,681 of 1,683)
     - ``coverage``
   * - branches of ``rtl/`` hit
     - at least 90 %
     - 99.5 % (1,003 of 1,008)
     - ``coverage``
   * - cover point bins hit
     - every bin that is not a known gap
     - 175 of 175, no known gap
     - ``coverage``

The figures are from ``make test`` with ``SEED`` 1 followed by
``make coverage`` in the two-core CI run of revision ``c52b2ce``, with 28
points excluded and the CI seeds of the random test included. The weakest
files are ``plw_cand_gen_enum`` (19 of 20 branches),
``plw_rate_recover_params`` (21 of 22 branches), ``plw_list_dec_paths`` (58
of 59 lines, 29 of 30 branches), ``plw_skip_ctrl_bank`` (31 of 32 branches)
and ``plw_skip_ctrl`` (48 of 49 lines, 73 of 74 branches). The points that no test reaches are listed in
``build/cover/uncovered.txt``. The branch of ``plw_skip_ctrl_bank`` is the
failing side of a function that only an assertion calls.

The flush whose queue head leaves in the same cycle
(``plw_cg_flush.cp_stage.head_leaving``) is hit by ``flush_pop``, which places
the ``CTRL.FLUSH`` write on each cycle of a window around the pop. The window
is set from the current RTL. In ``make test-top-flush_pop`` the third command
is flushed in the rounds with offsets up to 42 and runs as usual from offset
43 on, and the log names every round whose summary matched the alternative.
The round at offset 43, run alone with coverage, is the one that hits the
bin. If you change the RTL so that the pop moves out of the window, the bin is
left unhit and ``make coverage`` fails until you move the window.

Instrumentation makes the builds and runs of ``make test`` slower, and
``make coverage`` itself takes about 2 seconds. The figures below were
measured with ``JOBS=2`` on a shared 8-core machine with a load average near
15. On such a machine they vary by tens of percent between runs.

.. list-table::
   :header-rows: 1

   * - Step
     - Without coverage
     - With coverage
   * - build of the top-level testbench
     - 2 min 8 s
     - 3 min 5 s
   * - top-level cases ``e2e_list1``, ``traffic``, ``list_sizes``
     - 3.7 s, 4.8 s, 5.6 s
     - 4.8 s, 6.1 s, 7.7 s
   * - ``make test`` with every testbench rebuilt
     - 22 min 20 s
     - 19 min 28 s

The two whole runs were made at the same time, and the one without coverage
also set up its Python environment. Their difference is therefore within the
spread between runs. The build and case figures, about 45 % and 30 % longer
with coverage, are the better measure of the cost. CI runs ``make coverage``
on the builds of ``make test``, because building all testbenches twice would
cost more than the instrumentation.

Random test
-----------

The random test runs the case ``randomized`` on a list of seeds. One seed
fixes the whole run. The case draws its configurations, commands, payloads and
noise with NumPy from the seed, and the simulator is started with the same
seed (``+verilator+seed``), which also fixes the AXI stalls and the ``ready``
of the power controller. Each seed builds separate vectors in
``build/top/randomized_<seed>`` and prints a separate ``N passed, N failed``
line. All records, disposition tables, power decisions and LLR releases are
compared with the model as in the directed cases.

A seed starts with a configuration drawn from the whole space and then runs
occasions until its estimated decode time reaches about 240,000 cycles. All
configurations pass the commit checks. The draws are:

.. list-table::
   :header-rows: 1

   * - Item
     - Drawn from
   * - numerology and slot
     - 15, 30, 60 and 120 kHz, every slot of the frame
   * - decoder cores
     - ``GLOBAL.CORES`` 1 in one configuration of three and 2 otherwise,
       changed by some of the small changes between commits
   * - CORESETs
     - one to three, 1 to 45 groups (45 more often), duration 1 to 3,
       non-interleaved or interleaved with every bundle and interleaver size
       that the configuration checks allow, shift index 0 to 274, with or
       without their own scrambling ID
   * - search space sets
     - as many as there are CORESETs up to ten, common or UE-specific, up to
       8 candidates per aggregation level, mostly one to four size classes
       and random RNTI masks. About half of the configurations have a
       PS-RNTI entry and at least one wake-up set, with a budget of 0, 1, 2,
       3 or 8
   * - scheduled cells
     - in half of the configurations one to three configured entries of the
       cell table with distinct n_CI from 1 to 7. Each UE-specific set that
       is not a wake-up set has a cross-carrier entry for each configured
       cell with a chance of 0.6, with counts and size classes of its own.
       Small changes between commits move an n_CI or the counts of an entry
   * - size classes
     - 4, 6, 8, 12 or 16 classes with payload sizes 12 to 140, the sizes near
       both ends more often, four random fields and a wake-up position, and
       in about four classes of ten a carrier indicator at a random position
   * - RNTIs and list size
     - one to eight entries, at scattered indices in about a third of the
       configurations, sometimes one more disabled entry, with or without
       ``PS_RNTI``, that some set and class masks name. List size 1, 2, 4 or 8
   * - commands
     - a random CORESET, set mask, slot and buffer base, and a cell mask of
       the scheduling cell and some of the configured cells, now and then the
       scheduled cells alone. Cells and sets are dropped while an occasion has
       more than 24 decodes, except in one draw of ten, and a command past the
       96 raw or 64 decode limits is kept in about one draw of seven and gets
       ``CMD_ERROR``. About one command in sixteen is drawn to fail a command
       check, ``CELL_MASK`` among them, and in a wake-up configuration some of
       those are wake-up occasions of a window. Wake-up occasions are also
       drawn while ``WAKE_CTRL.ENABLE`` is clear
   * - ring
     - 4 to 128 slots at the start, then at some checkpoints 1 to 128, 2,048
       or 32,768 slots, at a base anywhere in the 32-bit address space
   * - LLRs
     - noise of standard deviation 0.05 to 0.9 around unit BPSK, with zero to
       four DCIs on free candidates: RNTIs of the candidate, RNTIs it does not
       check (among them that of the disabled entry), RNTIs that pass every
       early CRC check but the final one, and the PS-RNTI on wake-up
       candidates, usually at one placement per configuration. About one
       occasion in four carries no DCI

Between pushes the case draws these episodes, each one at least once per seed:

* a commit of a new or slightly changed configuration while occasions are
  queued, its shadow written while the commit before it may still be pending
* an abort of a noise-only command at a random time, accepted with any number
  of completed decodes as in ``abort``
* a flush behind a full ring, sometimes with a commit among the queued
  commands, as in ``flush``
* an ``SLVERR`` or ``DECERR`` on one of the next three bursts, then the clear
* the power controller holding ``ready`` low
* a pause of the ring reader.

The case also changes the AXI stalls, the ``ready`` rate of the power
controller, ``CLK_CTRL``, ``INT_ENABLE`` and the ring, and aborts a tag that is
not in the block. At checkpoints it waits for every output and reads
``INT_STATUS`` (with the interrupt check), ``STATUS``, ``QUEUE_STATUS``,
``RING_WR_PTR``, ``LLR_RELEASE`` and the counters. A counter is left out after
an event that makes it depend on timing (``CNT_TRIALS`` after an abort,
``CNT_OCCASIONS`` and the release count after a queue fill).

The random test does not draw these parts of the interface specification:

* a reset, which the directed case ``traffic`` makes under traffic;
* a commit that fails a check, a commit while another is pending, and a push
  or commit into a full queue, because each commit waits for the one before
  it and the queue is kept below its depth (``registers`` and
  ``commit_order`` make them);
* ``PSLVERR`` on an unmapped or read-only address, or on a ring write while
  the writer is busy, and partial ``PSTRB`` (``registers``);
* a ``CTRL`` write with several bits set, which the directed case
  ``ctrl_bits`` makes;
* an abort of a command that carries a DCI or of a wake-up command, whose
  outputs would depend on the abort point that the program leaves open, and
  an abort of a tag that two commands in the block share, because the tags
  run in sequence (``ctrl_bits``, ``abort_shared``, ``abort_twice`` and
  ``abort_flushed`` make them);
* a flush in the cycle the queue head leaves (``flush_pop``);
* more than one failed burst at a time, or a failed rewrite after the clear,
  which ``test-report_wr`` makes at the writer;
* two enabled RNTI entries with one value, the value 0, a C-RNTI above
  0xFFEF, cell IDs 1,008 to 1,023, budgets 4 to 7 and 9 to 15, and fields of
  disabled CORESETs and sets or of classes that no set monitors that would
  fail a check;
* a wrap of the epoch, the release count, the ring pointers or the counters,
  which a seed does not reach (the directed cases ``epoch_wrap`` and
  ``ring_wrap`` wrap the epoch, the release count and the ring pointers, and
  ``test-report_wr`` wraps the ring pointers at the writer);
* an occasion split over several commands with disjoint cell masks over one
  LLR region, because each command gets an image of its own (the directed
  cases of cross-carrier scheduling make it);
* an abort placed by a count of returned decodes, which ``abort`` and
  ``ctrl_bits`` make. The random aborts accept any count, as ``abort_any``
  does;
* parameters other than their defaults, which the parameter build sets for
  fourteen directed cases, among them ``DEC_CORES`` = 1, and
  ``test_enable_i`` high.

``make test-top-random`` runs the CI list, seeds 1 to 12, 9030, 20041,
20047 and 30001, JOBS at a time unless make already runs jobs in parallel.
The last four came from longer runs outside CI. Seeds 9030, 20041 and 20047
showed an assertion in the LLR bank of the decoder that did not wait for reset
and fired at the first clock edge of the power-up reset. Seed 30001 showed a
race in the ring reader of the testbench. The reader checked for a ring change
before it read ``RING_WR_PTR``, and a ring write from the program that
completed between the two then looked like a pointer far past the read
pointer. The reader now takes the ring change after the pointer read.

A seed that fails is moved to the known-failing list (``RANDOM_KNOWN_FAILING``
in ``dv/top/random.mk``), which runs each time, prints
``known failing seed N:`` before its result and does not fail the target. The
list is empty. You run one seed with ``make test-top-random-<seed>``. To run
more seeds outside CI, you use ``make regress SEEDS=N``, which runs seeds 1001
to 1000 + N, lets all seeds finish and fails if any of them failed. You can
move the start with ``REGRESS_FIRST``.

After the ring reader was fixed, ``make regress SEEDS=200 REGRESS_FIRST=30001``
passed on all 200 seeds with four jobs. The generator has since been widened
twice, for release 1.0 and then for cross-carrier scheduling and the second
decoder core, to the draws in the table above. Because each widening changes
every seed, the earlier runs cannot be repeated from the current tree. On the
generator of release 1.0,
``make regress SEEDS=150 REGRESS_FIRST=40001 JOBS=2`` passed on all 150 seeds
in 24 minutes with two jobs, vectors included. That run used the RTL before
the valids of the decoder leaf and the sorter got their reset. A later run
of the same seeds on revision ``477d521`` passed in about 13 minutes with two
jobs on two cores, and
``make regress SEEDS=300 REGRESS_FIRST=40151 JOBS=2`` passed on all 300 seeds
of revision ``a080201`` in 48 minutes on two cores beside two layouts.

On the current generator and the RTL with two decoder cores,
``make regress SEEDS=120 REGRESS_FIRST=50001 JOBS=3`` passed on all 120 seeds
of revision ``cb38483`` in 13 minutes with three jobs, vectors included, and
``make regress SEEDS=360 REGRESS_FIRST=50121 JOBS=3`` passed on all 360 seeds
of the same revision in 38 minutes, and
``make regress SEEDS=240 REGRESS_FIRST=50481 JOBS=3`` passed on all 240 seeds
of the same RTL and generator in 22 minutes, all beside other builds at a load
average of 10 to 20. The 720 seeds committed 3,033 configurations. Of these,
992 set ``GLOBAL.CORES`` to 1, 597 commits changed the core count, and 1,525
had one to three configured scheduled cells. Of the 23,458 commands without a
command error, 7,833 named a scheduled cell and 2,877 named scheduled cells
alone, and 482 commands failed with ``CELL_MASK``. The seeds merged the
candidates of three cells into one decode 10 times and never those of four,
which ``cell_duplicates`` and ``cell_merge_all`` do.

The vectors of the 16 seeds of ``make test-top-random`` (generator and model
of revision ``bec8c6c``) hold 540 occasions, 79 of them with a command error,
163 commands that name a scheduled cell, 63 commits (24 of them to one core),
34 aborts, 23 flushes, 24 AXI error responses and 74 power decisions. Their
expected summaries hold 309 ``HIT``, 38 ``CRC_FAIL``, 4,768 ``EARLY_STOP``,
921 ``DUPLICATE``, 1,445 ``INFEASIBLE``, 232 ``FOUND``, 46 ``BUDGET``, 318
``WINDOW`` and 741 ``ABORTED`` dispositions. These counts come from the
model, which takes each abort as landing before the first decode of its
command.

Vector format
-------------

The writer ``dv/top/write_vectors.py`` runs a case from ``dv/tests/cases``
and writes its directory under ``build/top/<case>``, under
``build/top/core1/<case>`` with ``--cores 1`` for the run at one core, or
under ``build/top_params/vectors/<case>`` with ``--queue-depth 4`` and
``--dec-cores 1`` for the parameter build. All files are plain text with one item per line. APB
addresses, register data, masks, command words, record words, tags and LLR
beat data are hexadecimal, and all other numbers (counts, cycles,
percentages, indices and beat addresses) are decimal.

``program.txt`` holds the operations that the testbench runs in order.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``write A D S E``
     - APB write of D to address A with strobes S and the expected
       ``PSLVERR`` E
   * - ``read A D M E``
     - APB read whose data must equal D where mask M is set, with the
       expected ``PSLVERR`` E
   * - ``poll A D M N``
     - read A until the masked data equals D, failing after N cycles
   * - ``observe K A M V1 V2 V3 V4``
     - read A, whose data under mask M must equal one of V1 to V4 and is
       kept as observation K for ``recif`` and ``altif`` lines. A value is
       repeated to allow fewer
   * - ``mark``, ``at N``
     - take the cycle in which the last APB transfer completed as the
       reference, then place the next APB transfer so that it completes N
       cycles after it. The step fails while the poller runs, and the
       transfer fails when it cannot complete in that cycle
   * - ``count K A M L H B``
     - read A, take the data under mask M less observation B (none when B is
       −1) as a count, which must lie from L to H, and keep the count as
       observation K for ``recin`` and ``altin`` lines
   * - ``load I N``
     - the demodulator writes image I once its region is free. The next N
       accepted pushes are taken as the commands that use it, and the region
       stays in use until the release of the last of them
   * - ``fill G L N T C0 C1``
     - with the ring reader stopped, push the command (C0, C1) until
       ``QUEUE_STATUS.LEVEL`` reaches L (the queue depth, with a refused
       push, when L is above the depth) and holds for 3,000 cycles, at most
       N times. Expected entries of group G that belong to pushes not made
       are dropped, keeping the last T
   * - ``sync R D L``
     - wait until the first R records, D decisions and L releases of the
       expected files have been seen
   * - ``wait N``, ``waitllr N``, ``waitrec N``
     - wait N cycles, N LLR reads, or until N records have been seen
   * - ``reset N``
     - assert ``rst_ni`` in the middle of a cycle for N cycles. The next
       operation starts in the first cycle after the internal reset ends
   * - ``resetsetup N E``
     - assert ``rst_ni`` in the middle of a cycle for N cycles, and start the
       next APB access after E rising edges in reset (E up to N + 1, the
       last cycle of the internal reset), so that its setup phase falls in
       the reset. The step ends once ``rst_ni`` is low, and the poller is off
   * - ``firstaccess``
     - the first cycle after the last reset held an APB setup phase
   * - ``ring E``, ``ringpause N``, ``poller E``
     - software reads the ring or not, stops reading for N cycles, or stops
       polling altogether
   * - ``axi AW W B G``
     - stall percentages of AW and W, largest B delay, and the number of
       bursts to gather before B responses are returned
   * - ``axierr K R``
     - answer the burst K places after the last accepted one with response R
   * - ``pwr M P``
     - power controller mode (0 random with P percent ready, 1 ``ready``
       held low, 2 always ready)
   * - ``irq E``
     - ``irq_o`` must equal E
   * - ``tstart``, ``tstop N T``
     - start the throughput clock, then wait for N OKAY write responses and
       check the cycles against T, or only print them when T is 0
   * - ``tkeep F``, ``tratio F G P``
     - keep the cycles of the last ``tstop`` as figure F, then check that
       figure G is at most P percent of figure F
   * - ``deccycles T``
     - no decode since the last such step took more than T cycles in its
       core from the hand-over of its context to its outcome, and at least
       one decode ended. With T = 0 the step only restarts the count. The step
       fails on a netlist
   * - ``abortend C N``
     - core C had a decode running (busy, with no outcome waiting) in the
       cycle in which the last abort took effect, and that decode ended (busy
       fell or the outcome came) at most N cycles later. The step fails on a
       netlist
   * - ``corecontexts C L H``
     - core C was handed L to H contexts since the last such step for that
       core (since the start for the first). The step fails on a netlist
   * - ``frontcycles T N``, ``frontgap``
     - since the last ``frontcycles`` step, at least N intervals between two
       filled contexts had a context that was not full in every cycle, and
       none of them took more than T cycles. With T and N both 0 the step
       only restarts the count. ``frontgap`` starts a new stretch, so that an
       idle gap before the next fill is not counted. Both fail on a netlist
   * - ``statreset``, ``wakemean T``
     - clear the wake-up statistics, then check the mean decodes per wake-up
       occasion against T / 1,000
   * - ``gate C E R F H I B S T``
     - since the last ``gate`` step the decoder clock gate closed at least C
       times, at least E of them at the end of a hold-off, new work came
       within a hold-off at least R times, the gate was open for
       ``FORCE_CLOCK`` alone for at least F cycles, ``HOLDOFF`` was
       changed during a hold-off at least H times, and ``test_enable_i`` was
       high in at least I idle and B busy cycles, holding the gate open
       alone in at least S of them, and changed at least T times while the
       decoder had work. A step whose minimums are all zero only restarts the
       counts
   * - ``abortwork E``
     - the decoder had work (E = 1) or none (E = 0) in the cycle in which the
       last ``CTRL`` write with ``ABORT`` completed, by the rule of the
       decoder clock without the abort itself. The step fails on a netlist
   * - ``sideseen N L1 ..``
     - the records checked so far matched an entry named L1 or any later
       name of the line (see ``side``) at least N times
   * - ``scan E``
     - drive ``test_enable_i`` to E from the next falling clock edge
   * - ``listmax N``
     - the model wrote the vectors for a build with ``LIST_MAX`` = N, which
       must be that of the testbench. Each program states it once
   * - ``queuedepth N``
     - the model wrote the vectors for a build with ``OCC_QUEUE_DEPTH`` = N,
       which must be that of the testbench. Each program states it once
   * - ``cores D C``
     - the model wrote the vectors for a build with ``DEC_CORES`` = D, which
       must be that of the testbench, and every configuration writes
       ``GLOBAL.CORES`` = C (0 when the case sets it itself). With C = 1, no
       core but core 0 may be handed a context. Each program states it once
   * - ``watchdog N``, ``say text``, ``end``
     - watchdog limit, a progress message, the end of the program

The writer refuses a ``read`` whose mask ends up empty, because it would
check nothing. Where the model cannot predict a register, the case gives the
value itself.

``images.txt`` holds each image as a line ``image I B N`` (index, first beat,
number of beats) followed by N lines ``address data``, where data is the
128-bit beat with LLR lane j in bits 8j + 7 to 8j.

``records.txt``, ``decisions.txt`` and ``releases.txt`` are split into
segments by ``seg`` lines, one segment per reset in the program plus one.
Because a ``seg prefix`` segment ends with a reset during traffic, any leading
part of it may be seen. The entries are:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``rec W0 .. W7``
     - a record, word 0 first
   * - ``orec G K W0 .. W7``
     - a record of the K-th push of fill group G
   * - ``recif K V W0 .. W7``
     - a record that is expected only when observation K was V. Otherwise
       only its alternatives are accepted
   * - ``alt W0 .. W7``
     - another record that is accepted in place of the previous one (the
       summary of a command aborted at a point the test does not pin down)
   * - ``altif K V W0 .. W7``
     - as ``alt``, but accepted only when observation K was V (the summary
       of a queue head that may have left the queue before a flush)
   * - ``recin K J V W0 .. W7``, ``altin K J V W0 .. W7``
     - as ``recif`` and ``altif``, but accepted only when V lies from
       observation K to observation J (the summary of an abort placed
       between two counts of returned decodes)
   * - ``side L0 L1 ..``
     - names for the previous record (L0) and each of its alternatives in
       order, under which the scoreboard counts the records that match them
   * - ``dec W D V T H``
     - a power decision: wake, dormancy, dormancy valid, window tag, from hit
   * - ``rel T``, ``orel G K T``
     - an LLR release tag, plain or of a fill group

``trials.txt`` is split into segments in the same way. It holds a line
``cmd T C L H`` for each summary of the segment in command order: the tag,
``GLOBAL.CORES`` of the epoch in which the model ran the command, and the
fewest and the most trials that the command can hand to the cores. A
candidate that ended as ``HIT``, ``CRC_FAIL`` or ``EARLY_STOP`` counts
towards both, and one that ended as ``ABORTED``, ``FOUND``, ``BUDGET`` or
``WINDOW`` only towards the most. Where a summary has alternatives, the
fewest and the most are taken over all of them.

A line of any of these files, or of ``program.txt``, that does not parse in
full fails the case, and so does an image with a beat missing.

Running the tests
-----------------

You run the unit tests and then all top-level cases with ``make test``, and
one case with ``make test-top-<case>``, for example
``make test-top-registers``. You set up the Python environment with
``make venv``. The simulation starts from random initial state
(``+verilator+rand+reset+2``) with the seed given by ``SEED`` (default 1), and
each case fixes a NumPy seed of its own. You can run the binary by hand on a
vector directory:

.. code-block:: sh

   build/top/obj/Vplw_tb_top +vectors=build/top/registers +apb_trace=1 +port_trace=100

With ``+apb_trace=1`` the binary prints each APB transfer, and with
``+port_trace=N`` it prints the APB and LLR ports for the first N cycles. You
can pass such options through a make target with ``TOP_RUN_FLAGS``, for
example ``make test-top-traffic TOP_RUN_FLAGS=+apb_trace=1``.

LLR fetch unit test
-------------------

``make test-llr_fetch`` runs ``plw_llr_fetch`` alone. The writer
``dv/unit/llr_fetch/gen_vectors.py`` takes the address (beat and lane) of every
soft bit of a candidate in transmit order from ``fetch.llr_addresses`` in the
model. The testbench sends the candidates of each occasion command as trials
with the tag and CORESET geometry of the command, followed by a release-only
trial, as the skip controller does. It plays the LLR buffer as a read port
with the fixed read latency that returns random data on cycles without a read.
Each LLR of the buffer image is a hash of its beat and lane, which makes an
LLR taken from the wrong place visible.

The testbench checks these rules:

* The beats of a candidate carry its E soft bits in the order of the model, 16
  to a beat, with ``count`` 16 on every beat but the last, ``last`` set on the
  last beat only, and −128 delivered as −128 or −127.
* The descriptor of each fetched trial comes out unchanged and in order.
* Each read lies in the footprint (``LLR_BASE`` up to ``LLR_BASE`` +
  ``DURATION`` × row stride − 1) of a trial that has been taken and whose
  last beat has not yet been sent, and whose command has not been released.
  Every beat that holds a soft bit of the candidate is read while the
  candidate is open.
* Each release-only trial gives one release, in order, with its tag, no
  sooner than ``LLR_READ_LATENCY`` cycles after the first read of every beat
  that the candidates of the command cover.
* The beat and trial outputs hold while valid and not ready. No read, beat,
  trial or release is presented, and no trial is accepted, in reset.
* A cycle watchdog fails the test after 4,000 cycles with work pending and no
  handshake.

.. list-table:: LLR fetch sweep
   :header-rows: 1

   * - Part
     - CORESETs
     - Candidates
   * - Non-interleaved
     - 1, 2, 3, 7, 16, 44 and 45 groups, duration 1 to 3, random (ignored)
       interleaver size and shift
     - every aligned position at every aggregation level
   * - Smallest interleaved
     - the smallest CORESET of each of the 18 interleaved combinations of
       duration, bundle size (2 or 6 for durations 1 and 2, 3 or 6 for
       duration 3) and R (2, 3, 6), every shift index from 0 to 274
     - all on every fifth shift, otherwise a set that holds every CCE once
   * - 45 groups, every shift
     - five interleaved 45-group (270-PRB) geometries, every shift index
     - an AL16 on even shifts, a lower level on odd ones
   * - Largest interleaved
     - the largest CORESET of each of the 18 combinations
     - every AL8 and AL16, 24 of the lower levels
   * - Buffer edges
     - three 45-group geometries with the footprint at the start and at the
       end of the buffer
     - every AL16 and the last AL1
   * - Measured
     - 45-group CORESETs, sent one at a time without backpressure
     - the 12 AL16 candidates that cover the most beats in the model, the
       12 with the most runs of adjacent PRBs, and the first AL16 of each
       non-interleaved duration
   * - Random
     - 400 commands of random geometry, shift and ``LLR_BASE`` (about one in
       ten with no candidate)
     - 1 to 10 random candidates
   * - Reset
     - 8 commands of three AL16 candidates, with a reset 1 to 150 cycles
       after the first trial is taken and a trial offered in the first cycle
       after it
     - AL16

All parts but the measured one run with random gaps between trials, the
beat output ready in 100, 90, 70 or 40 % of cycles and the trial output ready
in 100, 80 or 50 %. One binary holds a bench at read latency 2 and one at
latency 3. The whole list runs at latency 2 (16,724 candidates, 1,171 of them
with interleaved bundles on both sides of the CORESET end). The measured,
random and reset parts run at latency 3 on another seed (2,094 candidates).
If a candidate fails for a known reason, it is listed in the writer and runs
alone between two resets, and its result is printed without failing the
target.

.. list-table:: LLR fetch measurements (``make test-llr_fetch``)
   :header-rows: 1

   * - Figure
     - Latency 2
     - Latency 3
   * - read beats of the worst AL16 candidate (beats it covers)
     - 126 (126)
     - 126 (126)
   * - cycles from the trial handshake to the last beat of the worst AL16
       candidate
     - 176
     - 177

The worst candidate reads as many beats as it covers (126). No AL16 candidate
among the 3,615 that the writer ranks (every 45-group geometry at every
seventh shift index) covers more in the model. The target took 65 to 80 s
at ``JOBS=2`` on a machine shared with other builds, most of it in the
Verilator build.

Report writer unit test
-----------------------

``make test-report_wr`` runs ``plw_report_wr`` alone against an AXI4 slave
with random ``AWREADY`` and ``WREADY``, write responses after a random delay,
and ``SLVERR`` or ``DECERR`` on a random share of the bursts (up to 20 %).
A software model reads the ring at a random rate and pulses
``AXI_ERROR_CLEAR`` for one cycle at random times, mostly while the writer is
halted. When the writer is idle, the testbench resets the ring to a new base
and size in the cycle after, as the register block does for an accepted
``RING_BASE`` or ``RING_SIZE`` write. Each record carries its number, so every
burst shows which record it writes. The expected values follow from the
report ring rules of the *Plaster-WUS interface specification*, not from the
design.

The testbench checks these rules:

* AW and W hold while valid and not ready, every burst is one aligned 8-beat
  INCR burst with ``WLAST`` on the eighth beat only, and no more than
  ``AXI_MAX_OUTSTANDING`` bursts wait for their response.
* Each burst carries an accepted record, unchanged, to the slot of its
  pointer, and no record is issued while its slot still holds an unread
  record.
* ``RING_WR_PTR`` steps by one and passes a slot only when the slot holds its
  record, and software reads every record in order.
* A failed response while the writer is not halted halts it in the next cycle
  with the pointer of the failed slot, and no record is taken while halted
  or during a ring reset.
* The occasion-done strobe comes exactly when the pointer passes a summary.
* A cycle watchdog fails the run after 5,000 cycles in which no record is
  taken, no response returns and the write pointer does not move.

One binary holds a bench at 2, 4 and 8 bursts outstanding. Each runs eight
stretches of 3,000 records with their stall, error, read and ring settings
drawn from ``SEED``. The bench at 4 then writes 140,000 records into a ring
of 32 slots, which takes both 16-bit pointers past their wrap. The runs are
not merged by ``make coverage``.

CRC check unit test
-------------------

``make test-crc_check`` runs ``plw_crc_check`` alone against list decisions
that ``dv/unit/crc_check/gen_vectors.py`` writes with the outcome of each
trial from ``check_decisions`` in the model. The testbench plays the decoder
side. It loads the interleaver pattern through the read port, sends the
permutations and decoded bits of each trial in decode order and compares the
outcome, the passing list index and the RNTI entry. Its starved trials offer
decoded bits before the interleaver entries they need have loaded, which the
test of the decoder does not do. Other trials have several passing paths,
corrupted paths and RNTI sets that share their high byte. The test runs on two
seeds.

Candidate generator unit test
-----------------------------

``make test-cand_gen`` runs ``plw_cand_gen`` alone on three seeds against
vectors that ``dv/unit/cand_gen/gen_vectors.py`` writes from the model: the
candidate list and occasion information of every command, with commit markers,
resets in the middle of a command and random ready patterns. The queue ready of
the generator rises one edge after a reset ends. A queue entry offered in the
first cycle after a reset must therefore be taken by the second cycle. A second
bench checks the remainder of every value from 0 to 65,536 by every CCE count
from 1 to 135, the first CCE of every candidate position, and 1,440 hashing
cases from the model. Each result must carry the operands sent, in the order
they were sent. Each seed holds one occasion of 64 candidates, one of 96
candidates of one cell and one of 96 candidates of four scheduled cells, all
with 64 decodes and sent without backpressure. The test fails when any of
them takes more than 400 cycles from the pop to its first candidate or to its
occasion information.

.. list-table:: Candidate generator measurements (``make test-cand_gen``)
   :header-rows: 1

   * - Occasion
     - Pop to first candidate
     - Pop to occasion information
   * - 64 candidates, 64 decodes
     - 107 cycles
     - 172 cycles
   * - 96 candidates of one cell, 64 decodes
     - 139 cycles
     - 236 cycles
   * - 96 candidates of four scheduled cells, 64 decodes
     - 139 cycles
     - 236 cycles

Before cross-carrier scheduling, the generator took 90 and 155 cycles for
the first occasion and 122 and 219 cycles for the second.

The top-level case ``largest_occasion`` runs occasions of 96 candidates and 64
decodes through the whole block. In the vectors of the CI seeds of
``make test-top-random`` the largest occasions have 90 candidates and 63
decodes.

Rate recovery unit test
-----------------------

``make test-rate_recover`` runs ``plw_rate_recover`` alone on trials whose
expected contexts come from the model, and from py3gpp for the repetition
trials. It first checks the constant tables against their generator. Two
cores of the testbench take the four contexts in fill order, each the oldest
context that the other has not taken, so the testbench also checks that
trial t lands in context t mod 4. Each core reads the channel rows and the
interleaver pattern of its context through its own read port in a random
order, with idle cycles in which it selects another context, and it checks
each word at the clock edge after the one that returns it, while its next
read is already driven. The cores hold their contexts for random times, up
to 400 cycles, and release them out of order. The test fails unless every
context matches the model, all four contexts are full in some cycles, both
cores read in the same cycle and some context is released ahead of an older
one.

The test prints the cycles from the first beat of a trial to its context
valid for one trial of each aggregation level sent alone, and the worst under
backpressure. It then sends 12 worst trials (A = 140, AL16, E = 1,728,
N = 512) back to back, with a beat offered in every cycle and the cores
releasing each context as soon as they have read it. After the first four,
every interval between two context valids must be at most 534 cycles, half
of the 1,068 cycles of the worst decode, so that the front keeps two cores
busy. Rate recovery gives a context every 109 cycles, one cycle more than
the 108 beats of the trial, so the accumulation of one beat per cycle limits
it and not the frozen set, the interleaver or the copy into the context. The
LLR fetch, which feeds it, takes 176 cycles from the trial handshake to the
last beat of the worst AL16 candidate (``make test-llr_fetch``).

.. list-table:: Rate recovery measurements (``make test-rate_recover``)
   :header-rows: 1

   * - Trial
     - First beat to context valid
   * - AL1, K = 108, N = 128, sent alone
     - 68 cycles
   * - AL2, K = 164, N = 256, sent alone
     - 65 cycles
   * - AL4, K = 164, N = 512, sent alone
     - 63 cycles
   * - AL8, K = 164, N = 512, sent alone
     - 90 cycles
   * - AL16, K = 164, N = 512, sent alone
     - 144 cycles
   * - AL16, K = 164, N = 512, back to back
     - one context every 109 cycles (limit 534)

Polar construction reference
----------------------------

py3gpp 0.6.0 has no N selection, puncturing, shortening or pre-frozen set,
so the model implements them itself. ``make test-model-polar`` compares them
with a second implementation, ``dv/model/tests/polar_reference.py``, which
was written from TS 38.212 sections 5.3.1 and 5.4.1 without reference to the
code of the model. It takes the reliability sequence and the input
interleaver from py3gpp, as the model does, and has its own copy of the
sub-block interleaver pattern, polar transform, bit selection and rate
recovery. The target first checks the reference alone against hand-worked
values of N, J(n) and the pre-frozen set (including an odd E and the 9N/16
bound), against the frozen set and the encoder of py3gpp where no position is
pre-frozen, and against the rule that every shortened codeword bit is zero.

It then compares the model with the reference on every code that the block
decodes, which is A = 12 to 140 at every aggregation level where K ≤ E
(589 codes):

* K, N and the selection mode
* the information set, from both ``info_positions`` and ``frozen_mask``
* that every pre-frozen position of the reference is frozen in the model
* the recovered LLRs of two random soft-bit vectors per code, and that the
  positions filled with 0 (puncturing) or +127 (shortening) are exactly the
  positions that no soft bit carries
* the rate-matched bits of three random payloads per code, and for the first
  payload of each repetition code also the bits of py3gpp

The model does not return its pre-frozen set, so the set is compared through
the frozen mask and the fill positions of rate recovery. With E = 108 × L,
some rules of section 5.3.1.2 never act: 3N/4 − E/2 is always an integer,
K/E never equals 7/16, and no punctured code has E below 3N/4. A last check
therefore also compares the code parameters and frozen sets of every K from
36 to 164 with every E from K to 512 (every E above 512 is repetition).
The model and the reference agree on all of them.

.. list-table:: Codes compared (``make test-model-polar``)
   :header-rows: 1

   * - Codes
     - Repetition
     - Puncturing
     - Shortening
   * - block codes (589)
     - 258
     - 200
     - 131
   * - block codes whose information set the pre-frozen set changes
     - 0
     - 101
     - 131
   * - wider sweep (53,277)
     - 4,832
     - 33,341
     - 15,104

The target takes about half a minute. To show that it fails, six deliberate
test faults were applied one at a time to a copy of ``polar.py``, and the
target was run against the copy. None of them is in the repository.

.. list-table:: Deliberate test faults in a copy of the model
   :header-rows: 1

   * - Fault
     - Failed checks
   * - floor in place of the ceiling in the 3N/4 bound
     - wider sweep only (136 codes)
   * - ``16 * K < 7 * E`` in place of ``<=``
     - wider sweep only (13 codes)
   * - 9N/16 bound in place of the 3N/4 bound
     - wider sweep only (346 codes)
   * - 9/16 in place of the 7/16 threshold
     - every model check (40 block codes)
   * - shortened positions taken from the first N − E entries of J
     - frozen set and encoder (131 block codes), wider sweep
   * - puncturing that sends the first E bits of the interleaved codeword
     - encoder (200 block codes)

The first three faults leave the frozen set of every block code unchanged,
so they cannot corrupt a decode of the block. ``make test-rate_recover``
compares the RTL with the model on the same 589 codes.

Gate-level simulation
---------------------

``make gl`` simulates the netlist of the whole design that ``make synth-top``
writes (``build/synth/top/results/asap7/plw/base/1_2_yosys.v``, the final
netlist of the flow) with the ASAP7 RVT cell models of the platform from
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and the macro models of
``rtl/plw_macros.f``. You must run ``make synth-top`` first, because
``make gl`` does not start the synthesis and stops with a message when the
netlist is missing. You can point it at another netlist of ``plw_top`` with
``GL_NETLIST``.

The top-level test has not been built on the full-size netlist with the
24 GB of the build machine. For this reason you can run both steps at a
reduced list size. With ``GL_LIST_MAX=2``, ``make synth-top`` synthesizes
``plw_top`` with ``LIST_MAX`` = 2 into ``build/synth/top_list2``, and
``make gl`` takes that netlist, builds the testbench with the same
``LIST_MAX`` and has the model write the vectors for it, all under
``build/gl_list2``:

.. code-block:: sh

   make synth-top GL_LIST_MAX=2 NUM_CORES=2
   make gl GL_LIST_MAX=2

``make gl`` runs three targets, and all must pass:

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - What it checks
   * - ``gl-cells``
     - Icarus Verilog
     - the cycle models of the sequential cells that ``gl-top`` uses, against
       the library's models, by ``dv/gl/plw_gl_cells_tb.sv``
   * - ``gl-reset``
     - Icarus Verilog
     - the reset from X with nothing initialised, by
       ``dv/gl/plw_gl_reset_tb.sv``
   * - ``gl-top``
     - Verilator
     - one top-level case (``GL_CASE``, default ``e2e_list1``) with the
       testbench of the RTL run and the vectors of the model

Reset from X
~~~~~~~~~~~~

All nets of the netlist start unknown, and ``rst_ni`` is unknown for the
first quarter cycle. The testbench then drives ``rst_ni`` low, holds it low
over two rising edges and releases it on a falling edge. The specification
gives no minimum low time, because the reset is asserted asynchronously. The
check therefore uses the shortest one that a clocked driver gives. The inputs
are held at the values of an idle system throughout, with all APB inputs and
the LLR data at zero, AWREADY, WREADY and the ``ready`` of the power
controller high, no B response and ``test_enable_i`` low.

The outputs are sampled right after ``rst_ni`` falls and in the middle of
each cycle after that. From the fall of ``rst_ni`` until the second rising
edge after it rises (the internal reset), ``PREADY``, ``PSLVERR``,
``llr_req_o.en``, the AW and W valids, ``BREADY``, ``pwr_req_o.valid`` and
``irq_o`` must be 0, and the enable of each decoder core's clock gate (the
``ENA`` pin of its ICG cell) must be 0 or 1. After the internal reset these
eight ports and the enables (ten with two cores) must be 0 or 1 for 200
cycles. From the cycle in which ``rst_ni`` rises, all internal
ready and valid nets must be 0 or 1 as well.

The internal nets are listed at build time by ``dv/gl/gl_probes.py`` from the
netlist, into ``build/gl/plw_gl_probes.svh``: every named net and port of the
hierarchy below ``plw_top`` whose name contains ``ready`` or ``valid``, and
the output of every flop whose register name contains either word. The
top-level ports are checked by name as above. The script fails when the list
is empty or when the netlist does not hold exactly ``GL_DEC_CORES`` clock gate
cells, one per decoder core. The default is 2, because ``make synth-top``
leaves ``DEC_CORES`` at the default of ``plw_top``.
Icarus leaves out the concurrent assertions of the macro models
(``-gsupported-assertions``), which it cannot run.

Top-level case
~~~~~~~~~~~~~~

``gl-top`` builds the top-level testbench with ``PLW_GATE_LEVEL`` defined,
which instantiates ``plw_top`` without parameters and leaves out the probes of
the internal handshakes and the cover points, because the netlist keeps none
of the names they refer to. Everything else is the testbench of the RTL run:
the models, the scoreboard, the watchdog and the assertions on the ports,
including the quiet ports in reset. The testbench parameter ``LIST_MAX`` is
set to ``GL_LIST_MAX``, and the vectors are written by the model for that
``LIST_MAX`` into ``build/gl_list2/vectors`` (``build/gl/vectors`` at the full
size). A program whose ``listmax`` line differs from the build therefore
fails. Nothing in the netlist states its ``LIST_MAX``, and the netlist and the
testbench agree only because both come from the same make variable. The
commit of a list size above ``GL_LIST_MAX`` is refused, so a case must
configure none. ``cores_order`` decodes at list size 8, or at ``LIST_MAX``
where the vectors are written for less, so that it runs on the two-path
netlist.

Verilator takes the library's models of the combinational cells and ignores
their ``specify`` blocks. The three sequential cells of the netlist
(``DFFASRHQNx1``, ``DFFHQx4`` and ``ICGx1``) come from
``dv/gl/plw_gl_seq_cells.v`` instead. The library builds each flop from a UDP
table with a timing-check notifier input, and Verilator turns each notifier
into an event trigger of its own. With about 45,700 of them evaluated in every
step, a run of ``e2e_list1`` on the two-path netlist had not ended after 100
minutes. The cycle models give each cell's function without a notifier.
``gl-cells`` drives them and the library's models in Icarus with the same
random inputs for 20,000 clock cycles, changing data, enables, set and reset
only while the clock is steady, and compares the three outputs after every
change and clock edge wherever the library's output is known (about 300,000
comparisons). The set and the reset of ``DFFASRHQNx1`` are never low together
there, because the library cell then keeps a state that the cycle model does
not. The netlist ties the set high, and the cycle model stops a run in which
both are low. The check was shown to fail on three planted faults in copies of
the cycle models (a latch open while the clock is high, the set giving QN = 1
and an inverted ``DFFHQx4``). These are deliberate test bugs.

The netlist therefore runs with zero delay, two-state and from random initial
state, as the RTL does. Unknown values are the concern of the reset check in
Icarus, which keeps the library's models. The C++ of the model is compiled
with ``-O1`` and ``GL_JOBS`` jobs (default 2).

Either target passes only when the simulation exits with status 0 and prints
its summary line with at least one check passed and none failed. A failed
build, a run that stops without its summary (an assertion, a crash or the
watchdog) and a run that checked nothing fail. ``make gl`` stops at the first
target that fails, and you can run both with ``make -k gl``.

Figures of the two-core design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-core design (``DEC_CORES`` = 2) has been simulated at gate level on
its two-path netlist and, for the reset check, on its full-size netlist. The
reset checks ran on the netlists of ``make synth-top GL_LIST_MAX=2`` and
``make synth-top`` at 368.64 MHz on revision ``c52b2ce`` (655,622 and
1,336,009 cells and macros, two clock gates each), beside two layouts. The
cell check ran on the two-path netlist of revision ``05db502``, synthesized
at 2,713 ps, with the testbench of revision ``580f149``.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Build
     - Run
   * - ``make gl-cells GL_LIST_MAX=2``
     - 299,999 checks passed, 0 failed
     - not measured
     - not measured
   * - ``make gl-reset GL_LIST_MAX=2``
     - the eight control ports 0 in reset and known after it, both clock
       enables known in every cycle, and all 377 internal ready and valid
       nets known from the release on: 78,204 checks passed, 0 failed
     - 45 s, 7.0 GB peak
     - 65 s, 2.5 GB peak
   * - ``make gl-reset``
     - the eight control ports 0 in reset and known after it, both clock
       enables known in every cycle, and all 665 internal ready and valid
       nets known from the release on: 136,380 checks passed, 0 failed
     - 95 s, 13.8 GB peak
     - 106 s, 5.0 GB peak
   * - ``make gl-top GL_LIST_MAX=2``
     - not run, because no build has finished (see below)
     - stopped twice
     - not run

``make gl-top GL_LIST_MAX=2`` has not finished a build on the two-path netlist of
revision ``05db502``. The
first build was stopped after about 4 minutes at 6.2 GB, because the free
memory of the machine fell below 3 GB beside the other builds. The second was
stopped after 59 minutes, still verilating at a constant 6.2 GB, to give its
memory to the detailed route of the decoder core's layout.
A profile of that step, taken 47 minutes in, shows 99.8 % of its time in one
loop that walks a linked list, beside the inlining decision of Verilator. The release 1.0 netlist at two paths, with
half the cells, took 29 to 45 minutes in the same step. As a separate check,
Verilator 5.052 took 147 s to verilate a chain of 20,000 instances of a
one-line module, with and without ``--inline-mult 0``.

Two more builds ran on the netlist of revision ``dcf0049``. The first was
stopped after 79 minutes, still verilating, to give its memory to a layout.
The second ran with ``-fno-inline`` added to the Verilator flags and was
killed by the out-of-memory killer beside a layout's detailed router. Sampled
with ``perf``, the step that does not end spends its time in one loop that
counts a linked list and compares the count times six with 2,000, the default
of ``--inline-mult``, once for each cell instance. On the netlist of the whole
decoder core at one list path (``make pnr UNIT=plw_dec_core``), which has a
ninth of the cells, ``verilator --cc`` took 150 s, 154 s with ``--flatten``
and about the same with ``--inline-mult 0``, with 28 % of its time in that
loop, and 50 s with ``-fno-inline``, with none. On the netlist of the current
RTL (revision ``77e77b4``) a build with ``-fno-inline`` was stopped after 49
minutes of verilation at 9.5 GB, still in a step that spent its time in two
other loops over node lists, so it has not finished either. ``dv/gl/test.mk``
does not pass ``-fno-inline``.

Each case that the build is meant to run was run on the RTL build of two list
paths (``make top-small-bin``) with the vectors that
``dv/top/write_vectors.py --list-max 2`` writes. All three pass there:
``e2e_list1`` (348 checks, ends at cycle 37,316), ``registers`` (3,295
checks, cycle 6,735) and ``cores_order`` (342 checks, cycle 11,942). In
``cores_order`` both cores decode (29 and 16 trials), and 24 outcomes leave a
core while the other core still decodes an older trial. At list size 8
(``make test-top-cores_order``) the same case has 26 such outcomes. The
testbench prints these counts for each core from the probes of the RTL, which
the netlist run leaves out, so the netlist run can show only that the case
passes. The RTL and the netlist run with zero delay from the same vectors, and
``e2e_list1`` ended at the same cycle in both on the release 1.0 netlist.

The full-size two-core netlist of ``make synth-top`` (1,336,009 cells and
macros) passes ``make gl-reset``, as the table shows. Its top-level test was
not tried, for the reason given under the release 1.0 figures below.

Figures of release 1.0
~~~~~~~~~~~~~~~~~~~~~~

The figures below are of netlists with one decoder core, kept as history.
They are from ``make gl-reset`` on five netlists of ``make
synth-top``, on the shared 8-core machine with other builds running. The first
was synthesized from the RTL before the flops named below got their reset, the
second after it (and before the abort was keyed to the bank of the command).
The third is the two-path netlist of ``make synth-top GL_LIST_MAX=2``, checked
with ``make gl-reset GL_LIST_MAX=2`` on the RTL with the ``LIST_MAX`` check of
the commit. The fourth and fifth are the full-size and two-path netlists of
revision ``ccc408f``, the RTL of release 1.0. An earlier pair of
netlists of the RTL before the abort fixes of the skip controller (662,657 and
320,552 cells) passed with the same check counts.

.. list-table::
   :header-rows: 1

   * - Figure
     - First netlist
     - Second netlist
     - Two list paths
     - Release 1.0
     - Two list paths, release 1.0
   * - cells and macros
     - 656,475
     - 661,427
     - 318,387
     - 659,397
     - 320,871
   * - internal ready and valid nets listed
     - 562
     - 418
     - 273
     - 417
     - 273
   * - Icarus build of the netlist
     - 1 min 53 s to 1 min 55 s, 6.5 GiB peak
     - 1 min 48 s, 6.9 GB peak
     - 42 s, 3.5 GB peak
     - 49 s, 6.8 GB peak
     - 32 s, 3.5 GB peak
   * - run of about 200 cycles from X
     - 2 min 11 s to 2 min 57 s, 2.4 GiB peak
     - 2 min 3 s, 2.5 GB peak
     - 1 min 29 s, 1.3 GB peak
     - 57 s, 2.5 GB peak
     - 49 s, 1.3 GB peak
   * - control outputs (eight ports and the decoder clock enable)
     - 0 in reset and known after it in every cycle
     - 0 in reset and known after it in every cycle
     - 0 in reset and known after it in every cycle
     - 0 in reset and known after it in every cycle
     - 0 in reset and known after it in every cycle
   * - internal nets unknown after the release
     - 292 of 562 in every cycle up to the end of the run
     - none (86,281 checks passed, 0 failed)
     - none (56,991 checks passed, 0 failed)
     - none (86,079 checks passed, 0 failed)
     - none (56,991 checks passed, 0 failed)

On the first netlist ``make gl-reset`` failed. The nets that stayed unknown
for the 200 idle cycles after the reset were the following:

* ``lane_valid_q`` of the leaf stage of each decoder path (16 flops per path),
  which were flops without a reset;
* ``compare_cand_valid_q`` of the path-metric sorter (16 flops), which were
  flops without a reset;
* ``item_ready``, from ``item_ready_o`` of the DCI extractor to the skip
  controller. In the netlist it was computed from two payload bits of the
  item (``item_i[753]`` and ``item_i[754]``), which are not reset, and it was
  therefore unknown while no item was offered. Because ``item_valid`` is 0
  then, no transfer took place.

The RTL now resets both groups of flops and offers ``item_ready_o`` only
while ``item_valid_i`` is high, and ``make gl-reset`` passes on the second
netlist. The list of the second netlist holds all ``lane_valid_q`` and
``compare_cand_valid_q`` flops. The reason why it is shorter than the first
list was not looked into. The nets are counted twice where a port and the flop
that drives it carry the same name. ``make gl-reset`` also passes on the
fourth and fifth netlists.

``make gl-top GL_LIST_MAX=2`` passes ``e2e_list1`` on the one-core two-path
netlist of revision ``7986405`` (release 1.0 RTL), with the testbench of
revision ``3b94ed3`` (release 1.0), bit for bit against the model's
vectors: 26 records, 10 releases and 26 AXI bursts, 196 checks passed and 0
failed. The case ends at cycle 70,316, the cycle at which it ends in the RTL
run. The build took 40 minutes (2,424 s) at 6.2 GB peak on the shared
machine, beside a two-core CI run, and the run 18 s. An earlier build, of the
netlist of revision ``ccc408f`` with the testbench of revision ``d7a106a``,
passed 192 checks, and its steps are in the table below.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
   * - verilation with the testbench and the cycle models
     - 29 minutes (1,729 s), 6.0 GB allocated, 149 MB of C++ in 150 files
   * - C++ compile at two jobs
     - 4 minutes (254 s)
   * - whole build
     - 33 minutes (2,006 s), 6.2 GB peak
   * - run of ``e2e_list1``
     - 12 s, about 5,800 cycles per second

The same build also passes ``wake_modes`` (362 checks, 12 s) and
``registers`` (1,491 checks, 1 s) with ``GL_CASE``, and ``make gl-reset
GL_LIST_MAX=2`` passes on the same netlist (56,991 checks, run 48 s). A case must configure no
list size above ``GL_LIST_MAX``. ``traffic`` and ``abort`` configure list sizes
4 and 8, so at two paths their commits are refused, their waits for the first
LLR read never end and they stop at their watchdogs. They stop the same way on
the two-path RTL build. An earlier build of the same flow, on a more loaded
machine, took 86 minutes.

Most of the verilation is one step in which Verilator runs a tight loop at a
constant 3.1 GB (about 45 minutes in the earlier build). Switching off its data-flow optimizer
(``-fno-dfg``) did not change that step, and it was not looked into further.

Before the cycle models, two builds of earlier two-path netlists with the
library's models were tried. The first ran out of memory while compiling
Verilator's four grouped compilation units of about 140 MB each, which is why
``gl-top`` passes ``--output-groups 0`` and compiles each generated file
alone. The second built in 97 minutes at 8.5 GB into 583 MB of C++, and its
run of ``e2e_list1`` had not ended after 100 minutes. A profile of that run
showed its time spent testing the notifier triggers.

The full-size netlist of release 1.0 was not tried. Because Verilator builds
each cell into the model, the build grows with the cell count, and the full
netlist has about twice the cells of the two-path netlist.

The hierarchical mode of Verilator was tried as well, with a configuration
that marks the units of the netlist and the path modules of its decoder as
hierarchical blocks. Verilator 5.052 refuses it ("Unsupported: --lib-create
with --timing and delays"), because it builds each block as a library from
the whole file list, and that list holds the testbench package, whose classes
contain delays. Verilating the netlist alone as a library in hierarchical
mode, to link it into the testbench afterwards, was started and stopped when
memory ran short, before any block had compiled. The seven blocks that were
verilated took 1 to 4 minutes and about 2.1 GB each, and wrote 4 to 74 MB of
C++ each. Note that synthesis names each module after its instance. The two
decoder paths are therefore distinct modules (their LLR banks map to 20,551
and 21,098 cells), and a hierarchical build would still compile each of them.

Icarus cannot compile the top-level testbench, whose classes use mailboxes and
semaphores. The testbench switch and the build were checked earlier on a small
stand-in netlist, on which the case fails by its watchdog as it must.

Elaboration checks
------------------

``make elab`` reads the whole design into Yosys through the slang front end,
lowers its processes and fails on a latch other than the model of the decoder
clock gate (see Clock gate in *Plaster-WUS synthesis*), on a combinational
loop and on an undriven or multiply driven net.

It also fails when the reset drives anything but the asynchronous reset of a
flop. ``syn/check_reset.py`` reads the flat netlist that Yosys writes to
``build/elab/netlist.json`` and follows all loads of the block port ``rst_ni``,
of the ``rst_ni`` port of each module below ``plw_top`` and of each net that
drives an asynchronous reset. Any other load is reported with its module, cell,
pin and source line. For example, a copy of the design whose descrambler gates
its trial ready with the reset fails with::

   reset check: plw_descramble: the reset drives cell $10705 ($logic_and, pin A) at rtl/plw_descramble.sv:85, not a flop's asynchronous reset

The check also fails when it finds no ``rst_ni`` port, no module reset port or
no asynchronous reset pin. A ready that must be low in reset therefore takes
its reset term from state that the reset clears, either a reset state of the
state machine of the unit or a flop that rises at the first edge after release.
The reset synchronizer is checked like a unit. The one use allowed is in
``plw_clock_gate``, which holds the decoder clock open while the reset is
asserted, and the check prints this use. Because assertions are not read, their
use of the reset is not checked.

Parameter values refused at elaboration
---------------------------------------

The *Plaster-WUS interface specification* gives a legal range for four
parameters of ``plw_top`` (``OCC_QUEUE_DEPTH`` 2 to 15, ``MAX_CANDIDATES``
64, ``LIST_MAX`` 1, 2, 4 or 8, and ``DEC_CORES`` 1 or 2), and any other value
must stop the elaboration. The three port widths must match the package.
``make test-params-refused`` elaborates ``plw_top`` with slang once for each
value in ``dv/top/params.mk``. These are 19 illegal values (the value just
outside each end of each range, the illegal values between 1 and 8 for
``LIST_MAX``, a few more, and one wrong value of each port width) and 9 legal
values, among them each end of each range. ``DEC_CORES`` = 0, 3 and 1 and
``OCC_QUEUE_DEPTH`` = 1, 16 and 15 also go through Verilator lint with
``-Wall``.

An illegal value passes only when the tool exits with an error and prints an
``$error`` or ``$fatal`` of a file in ``rtl/`` whose message names the
parameter. An error of another kind, such as a reversed range, does not
count. A legal value passes only when the tool exits without an error and
without such a message, and slang must also print its closing line of a
successful build. A missing tool, a crash and a run of more than 600 s fail
the value. The script ``dv/top/params_refused.py`` prints one line for each
value and a ``N passed, N failed`` line for each tool. The target took 76 s
on one core.

A value on the known-failing list (``PARAMS_KNOWN_FAILING`` in
``dv/top/params.mk``) runs each time, prints ``known failing`` before its
result and does not fail the target. Each such value is listed with its
reason under known issues in the README. The list is empty, and on the
current RTL the target passes 28 checks with slang and 6 with Verilator.

When the target was added, slang accepted ``OCC_QUEUE_DEPTH`` = 1 and 16 and
``MAX_CANDIDATES`` = 63, 65 and 96, and refused ``OCC_QUEUE_DEPTH`` = 0 only
through a reversed range. The checks of ``plw_top`` were then simulation
assertions in an ``initial`` block, which no elaboration evaluates. They are
now elaboration-time ``$fatal`` calls. The level bound assertion of the
occasion queue is generated only where the level counter can pass it, because
at a depth of 15 Verilator lint found the comparison constant.

The specification gives no range for the other parameters, and the target
does not elaborate them. ``LLR_ADDR_WIDTH``, ``AXI_ADDR_WIDTH`` and
``AXI_ID_WIDTH`` must match the port structs, but no refusal is stated for a
mismatch. By hand, slang accepted ``LLR_ADDR_WIDTH`` = 11,
``AXI_ADDR_WIDTH`` = 40 and ``AXI_ID_WIDTH`` = 2 with the default structs,
and ``LLR_READ_LATENCY`` = 0. It refused ``AXI_MAX_OUTSTANDING`` = 0 only on a
reversed range in ``plw_report_wr``.

To show that the target fails, it was run with the known-failing list
emptied (6 of 25 slang checks failed), with ``DEC_CORES`` = 3 given as a
legal value for Verilator (1 failed), and with ``slang`` missing from the
path (``slang not found``, 1 failed). Each run ended with make reporting an
error.

Continuous integration
----------------------

``.ci/run`` installs the packages that are missing, creates the Python
environment and then runs four stages, each of them one make command. It
keeps its caches in the work tree, so that it also runs on a clean clone with
an empty ``HOME``. It stops at the first stage that fails,
writes everything to ``build/ci.log`` and ends with the sum of the ``N passed,
N failed`` lines. Each stage prints its wall-clock and processor time.

.. list-table::
   :header-rows: 1

   * - Stage
     - Command
     - Parallel work on N cores
   * - lint, tests and elaboration
     - ``make -jN JOBS=M lint test elab``
     - N make jobs, each Verilator build with M = N / 2 jobs (at least 2)
   * - coverage
     - ``make coverage``
     - one process
   * - proofs
     - ``make formal FORMAL_JOBS=N``
     - N proof tasks
   * - mutants
     - ``make mutants MUTANT_JOBS=N``
     - N mutants

Because most steps are single-threaded simulations, proofs and vector writers,
each stage runs one job per core. The generated C++ of all testbenches is
compiled through ccache, with the cache in ``build/ccache``, and the Verilator
runtime is therefore compiled once for all testbenches. The Makefile sets this
up whenever ``ccache`` is on your ``PATH``, and ``.ci/run`` installs it.
Because the formal harness simulation and the list decoder testbench with the
two-entry CRC queue build for minutes and run for seconds, their model code is
compiled at ``-O0`` (``VSIM_QUICK_BUILD``), as is that of the two testbenches
with one list path. All other testbenches are compiled
at the Verilator default of ``-Os``. This includes the list decoder testbench
at the product queue depth, which also runs the sweep of every legal code
(over four minutes at ``-O0`` against about 40 seconds at ``-Os``). The mutant
builds are described in the document *Plaster-WUS mutants*.

CI aims at ten minutes for lint, tests and elaboration and at half an hour
for the whole run. The figures below come from clean clones run
with an empty ``HOME`` and limited with ``taskset`` to two of the eight
cores of the shared machine, while layouts and other builds ran on the
rest. Because wall-clock times on that machine vary by tens of percent between
runs, the processor time (user and system) is the better measure of the work.

.. list-table:: CI stages on two cores (``.ci/run``)
   :header-rows: 1

   * - Stage
     - Before, wall
     - Before, processor
     - After, wall
     - After, processor
   * - ``make lint test elab``
     - 45 min 9 s
     - 32 min 43 s
     - 11 min 50 s
     - 22 min 47 s
   * - ``make coverage``
     - 3 s
     - 2 s
     - 2 s
     - 1 s
   * - ``make formal``
     - 11 min 24 s
     - 11 min 18 s
     - 5 min 45 s
     - 11 min 18 s
   * - ``make mutants``
     - 49 min 12 s
     - not measured
     - 23 min 17 s
     - 43 min 24 s
   * - whole run
     - 105 min
     - not measured
     - 40 min 56 s
     - 77 min 30 s

The "after" column is one run of ``.ci/run`` at a load average of 10 to 14,
with the times that it printed for each stage. It passed with 55,871 checks
passed and 0 failed, with the same mutant verdicts as before (23 killed,
five proved equivalent, two waived). The "before" column comes from the
previous ``.ci/run``, which ran one make job, one proof and one mutant at a
time on two cores. Its first stage was measured target by target in that
order with ``make -j1 JOBS=2`` at a load average of 15 to 22. Its proof time
is the sum of the 14 task times of the "after" run, because one job runs
them one after another, and its processor time is that of the same tasks.
Neither was measured separately. Its mutant and whole-run times are those of
an earlier revision with the same tests, which was measured once and not
target by target.

The cases and checks added after that run (the scan case, the reduced-size
build and its case, the sweep of every legal code, the aggregation level 16
points of ``make test-stats`` and the reset check) were measured in one more
run of ``.ci/run`` on a clean clone, limited to two cores while two layouts
ran on the other six. It passed with 70,940 checks passed and 0 failed in
36 minutes (2,140 s for the stages, 70.5 minutes of processor time). The
stages took 767 s for lint, tests and elaboration, 2 s for coverage, 330 s for
formal and 1,039 s for the mutants.

The next revision, whose unit tests also fail on a summary with no passed
check, was then run on all eight cores of the machine with nothing else
running, again on a clean clone with an empty ``HOME``. It
passed with 70,940 checks passed and 0 failed in 17.7 minutes (1,038 s for
the stages, 95.6 minutes of processor time). The stages took 266 s for lint,
tests and elaboration, 2 s for coverage, 323 s for formal and 445 s for the
mutants. The proofs take as
long as on two cores, because the bounded decoder proof alone runs for over
four minutes.

On a table of seven rows (M02, M03, M05, M09, M10, M29 and M31), the
previous ``dv/mutants/run.py`` with one job took 14 minutes 56 seconds of
processor time and the current one with two jobs 13 minutes 11 seconds, with
the same verdicts. Because the two ran at the same time on the same two cores,
their wall-clock times (18 minutes 14 seconds and 9 minutes 59 seconds) say
little. With one job, the previous script filled its compiler cache with the
same grouping as its copies, and the cache therefore already worked on two
cores. With more jobs it did not, as the document *Plaster-WUS mutants*
describes.

In the first stage, the builds of the testbenches took most of the
processor time. Before the change, ``make test-formal-sim`` took 6 minutes
31 seconds of processor time and ``make test-list_dec`` 4 minutes 57
seconds, nearly all of it in the builds. Built at ``-O0`` with two jobs,
the formal harness took 1 minute 36 seconds instead, and the run of seed 1
took 12 seconds instead of 3. One list decoder build took 1 minute 9 seconds,
and its run 19 seconds instead of 3. ccache found 40 of the 109 compiler runs
of the stage in its cache. Because the top-level cases and the random seeds
are short runs of one binary that write their vectors in 1 to 15 seconds
each, they were left as they are.

A run of revision ``477d521`` on a clean clone with an empty
``HOME``, limited to two cores while two layouts and a synthesis ran on the
other six, passed with 7,661,175 checks passed and 0 failed in 22.9 minutes
(1,363 s for the stages, 44 minutes of processor time). The stages took 586 s
for lint, tests and elaboration, 1 s for coverage, 156 s for formal and 617 s
for the mutants, so both aims were met in that run. A last run, of revision
``26dc071`` beside two layouts, passed the same 7,661,175 checks in 23.4
minutes (576 s, 1 s, 184 s and 627 s for the four stages). A run of revision
``c5e40e3``, which added the sorter proof at eight paths, the queue proof at
depth 8 and the parameter build at queue depth 4, passed 7,670,735 checks in
31.8 minutes on two cores beside the end of a layout and two probe builds
(671 s, 2 s, 478 s and 740 s, 62 minutes of processor time). The ten-minute
aim was therefore missed by 1.2 minutes and the half hour by 1.8 minutes. The previous two-core run,
beside three layouts and a gate-level build, took 63.3 minutes for nearly the
same tests, with the mutants as the longest stage. On this machine the load
beside the run therefore decides whether the aims are met.

The last run, of revision ``3b94ed3``, added six top-level cases
(``shortened_noisy``, ``common_scrambling``, ``ring_offset``, ``crnti_zero``,
``abort_window_behind`` and ``abort_window_reuse``) and the stricter checks
of the testbench audit. It passed 7,699,390 checks in 31.2 minutes on
two cores beside a gate-level build on three other cores (702 s, 1 s, 420 s
and 723 s, 60 minutes of processor time), so the ten-minute aim was missed by
1.7 minutes and the half hour by 1.2 minutes.

The block with two decoder cores runs every top-level case twice, once with
two cores in use and once with ``GLOBAL.CORES`` = 1, so the first stage holds
about twice the top-level runs. A run of revision ``db6602b`` on a clean clone
with an empty ``HOME``, limited with ``taskset`` to two cores while a layout,
a random regression and other builds ran on the other six, passed 14,571,326
checks with 0 failed in 53.3 minutes (1,445 s, 4 s, 488 s and 1,247 s for the
four stages, 102 minutes of processor time). The ten-minute aim is therefore
missed by 14.1 minutes and the half hour by 23.3 minutes on two cores.
A later run, of revision ``ebcf9f3`` (two more cases and documents), on a
clean clone with an empty ``HOME`` limited to four cores beside two layouts,
passed 14,571,844 checks with 0 failed in 29.9 minutes (818 s, 3 s, 263 s and
696 s, 107 minutes of processor time).
Revision ``a63fd3a``, which drops three assertions, passed the same checks on
all eight cores with nothing else running in 17.9 minutes (464 s, 3 s, 269 s
and 323 s).
Revision ``2c17674``, which removes each mutant's copy of the tree when its
check ends, passed the same 14,571,844 checks on a clean clone with an empty
``HOME``, limited to two cores beside a layout and a gate-level build, in
49.6 minutes (1,442 s, 4 s, 454 s and 1,071 s). Its build folder ended at
4.8 GB, where an earlier run that kept the copies had filled the machine's
disk. The ten-minute aim is missed by 14.0 minutes and the half hour by 19.6
minutes on two cores.
Revision ``6a907c4``, which adds the one-path builds of the decoder unit test
and the top level and the wake-up set check, passed 14,573,631 checks with 0
failed on a clean clone with an empty ``HOME`` on all eight cores in 17.9
minutes (536 s, 3 s, 230 s and 301 s), beside a gate-level reset check.
Revision ``ecf0173``, which adds the cases and checks of the second core's
probes, the duplicate and cross-carrier cases and ``make test-params-refused``,
passed 14,578,474 checks with 0 failed on a clean clone with an empty
``HOME``, limited to two cores beside two gate-level builds and a synthesis,
in 49.6 minutes (1,430 s, 4 s, 429 s and 1,114 s). The ten-minute aim is
missed by 13.8 minutes and the half hour by 19.6 minutes on two cores.
Revision ``c52b2ce``, which changes only the clock period of the synthesis and
layout constraints, passed the same 14,578,474 checks with 0 failed on a
clean clone with an empty ``HOME``, limited to two cores beside two layouts
and a synthesis, in 48.5 minutes (1,386 s, 4 s, 441 s and 1,073 s). The
ten-minute aim is missed by 13.1 minutes and the half hour by 18.5 minutes on
two cores.

Limitations
-----------

These are not checked at the top level:

* the ports and internal handshakes between power-up and the first rising
  clock edge in reset, because a synchronized reset that starts low from
  random initial state has no falling edge in simulation. The assertion at
  the end of each unit that its readies and valids are low in reset skips
  that first edge for the same reason. The gate-level reset check (see
  Gate-level simulation) covers power-up from X at the ports and at the
  named ready and valid nets of the netlist;

* that a running decode ends within 16 cycles of an abort, except for the
  worst trial in core 1 in the last two rounds of ``cores_abort``, and that a
  decision reaches the decision queue before the summary of its command,
  except in ``wake_stall``, where the summary of a command must not be
  written while its default waits for room in a full queue;
* the order in which the bits of one ``CTRL`` write act, other than through
  their combined outcome, because no pair of them has an outcome at the
  ports that depends on their order. ``ctrl_bits`` checks that each bit
  acts as it does alone and that a refused commit stops none of the others;
* that a command leaving the queue in the cycle of a flush is not flushed,
  because the ports show the pop only through ``QUEUE_STATUS``. For this
  reason ``flush_pop`` accepts either outcome when the head leaves within two
  cycles of the flush;
* that a push or commit whose setup phase meets the head leaving a full queue
  is taken. No case places it, for the same reason. A sweep of the push
  across the pop could show that the outcome changes from refused to taken,
  but not on which side of the meeting cycle it changes, because the bus
  that carries the push cannot read ``QUEUE_STATUS`` in the same cycle;
* the cycle in which the outcome of a wake hit reaches the disposition
  table, which the ports do not show. ``abort_meet`` therefore accepts
  either outcome in the rounds between its first and its last, and it tells
  them apart by ``RING_WR_PTR`` 800 cycles after the abort. That read relies
  on the four tries of the second command taking longer than 800 cycles;
* the cycle in which a command that reuses a window tag gets ``WINDOW``
  behind a discarded 2_6 try, and the cycle in which its candidate list is
  built. ``abort_window_late`` and ``abort_window_behind`` therefore accept
  any of the three summaries in each round and only require both sides of
  the crossing in each sweep. A ``WINDOW`` given before the discarded try has
  passed therefore still passes as long as one offset of the sweep comes
  before it, and so does an abort after ``WINDOW`` that shows as missed. In
  ``make test-top-abort_window_late`` on the current RTL, at both core
  counts, the summaries show ``ABORTED`` candidates up to offset 89 with the
  try in its fetch, 29 in rate recovery and 10 in the decoder, ``WINDOW``
  with status ``ABORTED`` for the next 4 offsets, and the abort missed from
  then on. With the first try in its fetch, offsets 3 to 19 also show the
  abort missed, which the specification allows only while the list of the
  second command is not yet built. In
  ``make test-top-abort_window_behind`` they show ``ABORTED`` candidates up
  to offset 13 behind the ring and 10 in both sweeps behind normal decodes
  (11 behind one normal outcome), ``WINDOW`` for the next 19 and 4 offsets,
  and the abort missed from then on. At one core
  (``make test-top-core1-abort_window_behind``) the figures are the same,
  except 10 behind one normal outcome;
* in ``abort_window_reuse``, the place of ``WINDOW`` itself. The case narrows
  the summaries by ``CNT_TRIALS`` only, so it finds an abort that shows as
  missed while one of the two normal outcomes has returned, and ``ABORTED``
  2_6 candidates after both. While none has returned it still accepts each
  of the three summaries, and on the current RTL the crossing lies there
  (``ABORTED`` candidates up to offset 86 with the try in its fetch and 15 in
  the decoder, and the abort missed at offsets 5 and 6 in the fetch, which can
  only come before the list was built). Of the 214 rounds of
  ``make test-top-abort_window_reuse``, 126 fall there, 46 between the two
  outcomes, 42 after both and 1 across the first. The case also takes
  ``CNT_TRIALS`` to count an outcome no earlier than 2 cycles before and no
  later than 4 cycles after it reaches the disposition table, which the
  specification does not state;
* ``RING_RD_PTR`` written more than the ring size behind ``RING_WR_PTR``;
* ``OCC_QUEUE_DEPTH`` other than 8, except in the fourteen cases of the
  parameter build, which run at 4. Each depth needs a testbench build of its
  own, and the random test, which keeps up to six entries in the queue, and
  the other directed cases run only at 8. Only the proof of the queue module
  runs a depth that is not a power of two (3);
* the refusal of parameter values at elaboration other than those of
  ``make test-params-refused`` (see Parameter values refused at
  elaboration), and a refusal that appears only when a simulation starts;
* the core of a trial whose command can be told apart from the command
  ahead or behind only by the number of its aborted or untried wake-up
  candidates. The core epoch check then accepts a hand-over to core 1 when
  any command that the trial can belong to had two cores;
* an ``INT_STATUS`` bit cleared in the cycle in which its event recurs, and
  two interrupt events in one cycle other than by chance, because the ports
  do not show the cycle of an event;
* a record that reaches the writer during the access phase of a
  ``RING_BASE`` or ``RING_SIZE`` write;
* a ``CTRL`` write with ``ABORT`` whose ``ABORT_TAG`` byte has its strobe
  low. ``registers`` checks the unstrobed byte of ``COMMIT`` only;
* the wrap of the ring pointers with a ring of more than 64 slots;
* the wrap of the 32-bit counters, which no case drives that far.

The queue-fill steps take the block as stalled once the queue level has held
for 3,000 cycles with the ring reader stopped or the decision queue full. A
block that pops a command later than that fails the checks of the queue level
that follow. The model takes every push of a fill, and the testbench drops
the expected summaries and releases of the pushes that the block did not
take. After a fill, ``CNT_OCCASIONS``, ``RING_WR_PTR`` and the count of
``LLR_RELEASE`` are therefore compared only through the records and releases
that the scoreboard sees, and ``wake_stall_overflow`` starts its second stall
from reset for this reason.
