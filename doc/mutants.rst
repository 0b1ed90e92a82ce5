Plaster-WUS mutants
===================

The mutants are deliberate test bugs. Each is a one-line RTL fault, applied
to a copy of the tree and never to the product, and their purpose is to show
that the tests notice a wrong line. ``dv/mutants/draw.py`` drew 30 lines with
``shuf`` across the units, half in control logic and half in data logic, and
picked the fault of each line from a fixed list of operators. Later draws in
units that changed added rows, and the table now holds 43. The table
``dv/mutants/mutants.tsv`` keeps each mutant as its file, line, old text, new
text, the check that catches it and, where it is waived, the reason. A row
leaves the table only if its line is gone or it no longer builds, and a later
draw only adds rows.

Running the mutants
-------------------

You run all mutants of the units listed in ``dv/mutants/enabled.txt`` with
``make mutants``. For each row, ``dv/mutants/run.py`` copies ``rtl``, ``dv``,
``syn``, ``sw`` and the ``Makefile`` into ``build/mutants/<id>``, replaces
the line (found by its text when it has moved), checks that the copy still
builds with a Verilator lint of the whole design, and then runs the row's
check in the copy. When the check ends, the copy is removed and its verdict
and the end of its output are kept in ``build/mutants/<id>.log``, because
the copies of a full run need more disk than a build machine may have. Pass
``--keep`` to ``run.py`` to keep them. The check is one of these:

.. list-table::
   :header-rows: 1

   * - Check
     - Verdict
   * - a make target, such as ``test-crc_check``
     - killed when the target fails, by a failing check or the testbench's
       cycle watchdog
   * - ``equiv:<module>``
     - equivalent when Yosys's equivalence passes prove the mutated module
       equal to the original, cycle for cycle
   * - ``nextstate:<module>``
     - equivalent when every register and output of the mutated module has
       the original's next-state logic
   * - ``nextstate:<module>:<relation>``
     - equivalent when the same holds except for the registers that the
       relation module names, and the relation is inductive. With
       ``:abc`` appended, ABC decides it on two-valued logic

A build error and a wall-clock time-out are never counted as a kill. A check
that fails on an RTL assertion counts as a kill, as the cycle watchdog does,
and the results below name the assertion where one stopped the run. The run
ends with ``N passed, N failed``, where a mutant passes when it is killed or
proved equivalent. A survivor fails the run unless it carries a waiver (at
most two) or you list it in ``dv/mutants/known_survivors.txt``, which makes it
a known issue.

To run chosen rows whatever their unit, for example the rows of a new draw,
you call the script directly:

.. code-block:: sh

   python3 dv/mutants/run.py --workdir build/mutants --jobs 3 --only M34,M35,M36

Before the rows run, ``run.py`` builds in ``build/mutants/base`` the vector
files of each row's test and the unmodified testbench of each test that two or
more rows name. The testbench builds fill a compiler cache in
``build/mutants/ccache``. Each copy gets those vector files, because they come
from the model and do not depend on the RTL. The copy then builds its
testbench from its mutated RTL. Mutant builds keep each module in its own C++
files and concatenate them into a fixed 16 groups, and a copy therefore
recompiles only the groups that hold the mutated module. Without a fixed count
Verilator groups the files by its job count, and a cache filled by a build
with more jobs than the copies use gives them no hits.

Where ``ccache`` is not installed, nothing is cached. Every copy then builds
its testbench in full, and the build of the unmodified testbenches only costs
time. In the run of ``make mutants`` below, which had no compiler cache, a
copy's top-level testbench took between 29 seconds and 3 minutes to build,
depending on the load.

The equivalence check (``dv/mutants/equiv.py``) reads the original and the
mutated module with the whole file list, flattens both and matches their
signals by name. It then proves each matched signal of the mutant equal to
the original from the matched signals around it, looking two cycles back
(``equiv_simple``), and proves what is left by induction (``equiv_induct``).
It reads the RTL as Yosys does. A write to an index past the end of a vector
is dropped, as the language reference requires. A read past the end gives an
undefined value, and undefined values are modelled. A mutant is therefore
shown equivalent only where the value of the original is itself undefined or
the undefined value cannot reach a matched signal. Run alone for M16, the
check proved all 3,079 matched signals of ``plw_crc_check`` in 11 minutes on
the shared machine (5 minutes of processor time).

Next-state check
----------------

The next-state check (``dv/mutants/nextstate.py``) shows equality from
reset for mutants whose registers differ from the original's by name or
value, which the equivalence check cannot match. It reads both copies of the
module, flattens them, maps memories to registers and cuts each register into
an input that carries its present value and an output that carries its next
value. A flop that is left uncut stops the check. Both copies then see the
same inputs and the same present register values, and one SAT call proves that
each output and the next value of each register are the same function of them
in both copies. Copies that start from the same register contents, including
after a reset, therefore stay equal in all cycles, with no bound on the number
of cycles.

Where a mutant changes a value that is never read, some registers do differ.
A relation module in ``dv/mutants/formal`` names them by their flattened
path, with ``gold__`` and ``gate__`` ports for the two copies and ``both__``
ports for registers that stay equal. Each copy then has a separate input for a
named register. The check assumes the relation of the present values and
proves it of the next values, together with equal next values for all other
registers and equal outputs. The relation is therefore an induction invariant.
If you write a relation, the reset values must meet it, because a reset is one
of the next values proved. A relation that no state meets would make the proof
empty. The check therefore also finds one state that meets the relation and
fails if there is none.

The SAT solver of Yosys models undefined values. Without a relation, an
undefined value of the original matches any value of the mutant. With a
relation, an undefined value matches only an undefined value. ABC is used for
the pair of skip controller and LLR fetch, because the solver of Yosys had not
finished after 29 minutes. ABC works on two-valued logic, and each undefined
value (such as the read of an array past its end) is made zero in both copies
before the proof. That proof therefore holds for designs that read zero there,
not for all values that an undefined read can take.

The check fails on a counterexample, an undecided proof, a build error or a
missing file. It found a counterexample each time it was run on a mutant of
the start branch of the schedule walker (``lo_q <= '1`` on a start), on a
walker whose frozen-node flags are combined with ``|``, on a path module whose
claim loop stops one path early and on a skip controller that inverts the
candidate of a real trial.

Results
-------

The restructure of the decoder removed the lines of M18, M19 and M21, and
their rows left the table. A later draw added M31, M32 and M33 on lines of the
restructured decoder (data logic, as the three removed rows were). Rows whose
line had only moved keep their text with the new line number. The line of M12,
an ``if`` on the reset of the abort and error-clear pulses, was first run
against ``test-top-registers``, which never aborts. Its row therefore now
names ``test-top-abort``.

``make mutants`` ran all 30 rows in 12 minutes 47 seconds with four jobs on
the eight-core machine, most of it the equivalence check of M16. The run ended
with 22 mutants killed, M16 proved equivalent, M01 and M26 waived, and M28,
M29, M30 and M33 listed as known survivors. M12 was then run alone against
``test-top-abort`` and is killed.

M28, M29, M30 and M33 then moved to the next-state check.
``dv/mutants/run.py``, the script behind ``make mutants``, ran a table of
those four rows and M16 with two jobs on the shared machine and proved all
five equivalent in 6 minutes 46 seconds (13 minutes 23 seconds of processor
time). The rows took 4.7 minutes (M28), 1.2 minutes (M29),
0.6 minutes (M30), 0.5 minutes (M33) and 6.2 minutes (M16). In the
clean-clone ``.ci/run`` limited to six cores, ``make mutants`` with three jobs
then took 16.5 minutes and ended with 23 mutants killed, M16, M28, M29, M30
and M33 proved equivalent and M01 and M26 waived. With one job on two cores
it took 43.4 minutes with the same result. In the two-core ``.ci/run`` of
revision ``c5e40e3``, with two jobs, it took 12.3 minutes (740 s), and no
mutant failed.

Rows of the second decoder core
-------------------------------

The second decoder core and cross-carrier scheduling changed the candidate
generator, the register block, rate recovery, the skip controller, the DCI
extractor and the report writer, and added the dispatch unit. No line of an
earlier row was removed. The lines of 16 rows moved, and these rows keep
their text with the new line number, except M14. The commit checks now stage
their first results in ``entry_check_d``, and M14's line writes that struct
instead of ``entry_fail_d``, so its row carries the new text with the same
fault. A draw in the changed units then added M34 to M46, seven in control
logic and six in data logic. The dispatch unit joined
``dv/mutants/enabled.txt`` with these rows, because its own test
(``make test-dec_dispatch``) passes.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Fault
     - Result
   * - M34
     - dispatch
     - merge buffer counts reset to ones
     - killed by ``test-dec_dispatch`` on the assertion
       ``plw_dispatch_order_held``
   * - M35
     - dispatch
     - a core's outcome is taken only while its merge buffer is full
     - killed by ``test-dec_dispatch`` on the assertion
       ``plw_dispatch_no_stall``
   * - M36
     - dispatch
     - the next context to dispatch stays at context 0
     - killed by ``test-dec_dispatch`` (8,006 failed checks of the
       one-core build)
   * - M37
     - rate recovery
     - code length raised to the lower limit also when it equals it
     - proved equivalent (``equiv:plw_rate_recover_params``), because the
       raise then writes the value already held
   * - M38
     - rate recovery
     - frozen bound ⌈3N/4 − E/2⌉ of a punctured code computed with + E/2
     - killed by ``test-rate_recover`` (a trial check and the cycle
       watchdog)
   * - M39
     - skip controller
     - summary due for a bank that is not issued
     - killed by ``test-top-wake_modes`` on a register write refused with
       PSLVERR and on its records
   * - M40
     - skip controller
     - disposition table never complete
     - killed by ``test-top-wake_modes`` on the assertion
       ``plw_skip_issued_complete``
   * - M41
     - candidate generator
     - lowest set bit of a set, entry, level or size-class mask taken as
       the highest
     - killed by ``test-cand_gen`` on the assertion
       ``plw_list_read_written``
   * - M42
     - candidate generator
     - high partial product of the modulo reduction subtracted instead of
       added
     - killed by ``test-cand_gen`` on the assertion
       ``plw_mod_remainder_range``
   * - M43
     - register block
     - interrupt output set by any enabled or pending event
     - killed by ``test-top-registers`` (20 checks of ``irq_o`` fail)
   * - M44
     - register block
     - queue pointers stay at entry 0
     - killed by ``test-top-commit_order`` on the assertion
       ``plw_regs_queue_pointers_agree``
   * - M45
     - DCI extractor
     - occasion tag of a summary record written to the second word instead
       of the first
     - killed by ``test-top-e2e_list1`` (10 record checks fail)
   * - M46
     - report writer
     - entries and pointers held at their reset values while the block
       runs
     - killed by ``test-report_wr`` on the assertion
       ``plw_entries_bound``

``dv/mutants/run.py --only M34,M35,...,M46`` with three jobs on the shared
machine took 7 minutes 35 seconds (22 minutes of processor time) and ended
with 12 rows killed and M37 proved equivalent. The proof of M37 matched and
proved 1,607 signals in 12 seconds.

Eight of these kills stopped on an RTL assertion before the testbench saw a
difference. The mutant binaries of those eight were therefore run again with
``+verilator+noassert``, which turns the assertions off, on the same vectors.
Each then failed on the testbench's own checks. The cycle watchdog stopped
M34, M35, M36 and M40 (M36 also after a wrong record), M44 gave wrong LLR
releases and records, M41 gave wrong candidate lists for all three seeds,
M42 failed 1,574 of the 1,713 arithmetic checks and M46 issued records over
unread ring slots. No script repeats these runs. These three rows
were drawn against ``test-top-throughput_cores``, which kills them on the
assertions ``plw_dispatch_order_held``, ``plw_dispatch_no_stall`` and
``plw_skip_outcome_order``. Their rows now name ``test-dec_dispatch``, whose
build is much smaller, and ``dv/mutants/run.py --only M34,M35,M36`` kills
all three with it (2.0 minutes each with three jobs).

M01 is now killed by ``test-cand_gen``, and its waiver has been removed. The
configuration vector now holds the scheduled-cell table, the wake-up fields,
the C-RNTI and the cell ID above the CORESET entries. Verilator reads the
missing CORESET entry 3 from these bits, and its enable bit is bit 4 of the
cell ID. Seed 1 commands CORESET 3 with a cell ID of 501, and commands 38 and
90 end with ``CMD_ERROR`` code 2 (set not on CORESET) instead of code 1
(CORESET disabled). As for M22, a four-state simulator would read an
undefined value.

``make mutants MUTANT_JOBS=3`` then ran all 43 rows in 26 minutes 13 seconds
(1,573 s) on the shared eight-core machine at a load average of 16 to 22,
with no compiler cache. It ended with ``42 passed, 0 failed``: 36 mutants
killed, M16, M28, M29, M30, M33 and M37 proved equivalent, and M26 waived.
No mutant is listed as a known survivor.

The candidate enumerator now searches its set, entry, level and size-class
masks for their lowest set bit with one function instead of four. The lines of
M11 and M41 moved, and both rows keep their text with the new line number.
M41's line is now the search of all four masks, so its fault reaches each of
them. ``dv/mutants/run.py --only M11,M41`` kills both with ``test-cand_gen``,
M41 again on the assertion ``plw_list_read_written``. With
``+verilator+noassert``, the M41 binary fails 461, 459 and 460 list checks on
seeds 1, 2 and 3.

The dispatch now copies the descriptor of each bound context into a register
per core. The lines of M34, M35 and M36 moved, and the three rows keep their
text with the new line number. ``dv/mutants/run.py --only M34,M35,M36`` with
two jobs kills all three with ``test-dec_dispatch``, M34 on the assertion
``plw_dispatch_order_held``, M35 on ``plw_dispatch_no_stall`` and M36 in its
one-core build.

Surviving lines
---------------

These mutants survived the tests that the table first named. Each is now
killed by a test, proved equivalent or waived. No row of the second draw
survived its test.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Fault
     - Result
   * - M01
     - candidate generator
     - CORESET index compare ``<`` made ``<=``
     - waived while the configuration vector ended above the CORESET
       entries, and killed by ``test-cand_gen`` since the cell table was
       added, see above
   * - M05
     - CRC check
     - decoded bit ready when the interleaver entry is loaded in the same
       cycle
     - killed by ``test-crc_check``, whose starved trials offer the decoded
       bits before the interleaver table has loaded
   * - M16
     - CRC check
     - final check loop runs to RNTI entry 8
     - proved equivalent (``equiv:plw_crc_check``), because the extra pass
       only writes past the end of the pass vector
   * - M22
     - register block
     - candidate count check loop runs to level 5
     - killed by ``test-top-registers``, whose commit of a set with RNTI
       entries 0 and 3 is refused by the mutant
   * - M26
     - skip controller
     - summary item defaults to ones
     - waived, see the table
   * - M28
     - skip controller
     - release-only trial defaults to ones
     - proved equivalent over the skip controller and the LLR fetch, see
       below
   * - M12
     - register block
     - abort and error-clear pulses held in reset
     - killed by ``test-top-abort``
   * - M29
     - list decoder
     - pointer claim loop runs to path 8
     - proved equivalent (``nextstate:plw_list_dec_paths``), because the
       extra pass only writes past the end of the pointer array, which
       elaboration drops
   * - M30
     - list decoder
     - low bound of the schedule walker resets to ones
     - proved equivalent, see below
   * - M33
     - list decoder
     - frozen-node flags past the end of each stage default to ones
     - proved equivalent with the decoder's held code length, see below

M22 is killed in Verilator only because Verilator reads the out-of-range
candidate count from the next field of the search space word, the low four
bits of the RNTI mask. A four-state simulator would read an undefined value,
and the ``if`` would not fire.

M30 is proved by ``nextstate:plw_list_dec_sched:plw_list_dec_sched_relax``.
The relation lets the walker's low bound differ while the walk is idle. A
start loads the bound before the walk leaves idle, and only a walk away from
idle reads it. The relation is therefore inductive, and no input is
constrained.

M33 changes only flags that the walker never reads while the walk stays
within the code. The check
``nextstate:plw_list_dec_sched_held:plw_list_dec_sched_walk`` runs on the
harness ``plw_list_dec_sched_held``, which feeds the walker at a start the
code length given, limited to N_MAX_LOG2, and from then on the code length of
that start. This is what the decoder guarantees. The decoder gives the walker
the code length of the context that it selected and holds that context from
the start of the trial until it releases it after the outcome. Rate recovery
never writes a context that is held, and it limits the code length to
N_MAX_LOG2. The walker reads the code length only at a start and while it
visits a node, and the held value outside a walk therefore changes nothing.
The relation ``plw_list_dec_sched_walk`` has no register that differs. It is
the invariant that the next node to visit starts at a multiple of its size and
ends within the code, and it is proved with the rest. Without the limit the
walker alone can tell the mutant apart, because a code length that changes
during a walk moves the walk past the end of the code, where the flags of the
mutant are read. This was found by reading the walker and not by a run.

M28 is proved by ``nextstate:plw_skip_fetch:plw_skip_fetch_relax:abc`` on
the harness ``plw_skip_fetch``, which joins the skip controller and the LLR
fetch by their trial handshake as the top level does and leaves all other
ports free. The relation ``plw_skip_fetch_relax`` lets a release-only trial
differ in the fields that it takes from a candidate (candidate index, first
CCE, aggregation level, scrambling initializer, payload size and RNTI mask),
both in the skip controller's trial and side registers and in the trial
register of the fetch's bundle map. The map's bundle position and count may
differ while the map holds, waits or is in its reset state after a
release-only trial, because the next trial loads them again before it marks a
bundle. The fetch queues only trials that are not release-only. It passes the
tag, duration, base and stride of a release-only trial to its walk, and these
are the same in both copies.


Fault probes
------------

Three probes planted faults of their own, outside ``dv/mutants/mutants.tsv``,
each in a copy of the RTL tree. These are deliberate test bugs, not product
changes, and no script in the project repeats them. Each copy ran the
top-level cases most likely to see its fault and then the rest of
``TOP_CASES``. A fault counts as found when a case fails on a check, an RTL
assertion or the cycle watchdog. The first probe (16 faults in the skip
controller, the wake-up history, the report writer and the occasion queue)
found 13. The second (12 faults in the decoder, the sorter, the CRC check, the
DCI extractor, the candidate generator, the LLR fetch and rate recovery) found
10.

The third probe planted 20 faults where the first two had planted few. They
were in the descrambler (the −128 clip, the jump over the warm-up, the bit
order within a beat), the candidate generator (the common scrambling
initializer, the fold of the hashing product, the CCE wrap, the duplicate
key), the bundle map of the LLR fetch (the shift index reduction, the bundle
shape), rate recovery (the saturation floor, the first repeated row), the DCI
extractor and its item (the dormancy mask, the class of the wake position),
the commit checks (two interleaver checks, the shift index check), the report
writer (the slot address, the write strobes) and the wake-up history (the
eviction of the oldest entry, the match of cleared entries). The top-level
cases found 17. Five of them stopped on an RTL assertion before a record
differed. These were the missing −128 clip
(``plw_rate_recover_accum_llr_range``), the shift index left at the bundle
count when it is a multiple of it (``plw_fetch_map_shift_reduced``), a bundle
of 2 REGs at duration 1 marked as one PRB
(``plw_rate_recover_accum_beat_last``), the hash fold that takes equal halves
as a borrow (``plw_hash_range``) and the CCE wrap that keeps a start equal to
the span (``plw_cce_first_range``).

Two of these change no record in any case. The reduced shift of exactly the
bundle count still wraps once in the interleaver sum, so every bundle lands
where it should. The halves of the hashing product are equal only for a
C-RNTI of 0, because 65,537 is prime, and no case decoded a UE-specific set
with a C-RNTI of 0. ``traffic`` fires the assertion with a command pushed
before the first commit. The new case ``crnti_zero`` decodes UE-specific
candidates of two CORESETs at a C-RNTI of 0. On the copy with this fault it
stops on ``plw_hash_range``, and on a copy that also lacks that assertion
and ``plw_mod_value_range`` two of its record checks and the cycle watchdog
fail (3 of 80 checks). The two bundle map faults and the duration 3
interleaver check were found first by ``cover_dispositions``, and the wrong
class of the wake position by ``ctrl_bits``, after the cases aimed at them had
passed. ``registers`` now also commits the CORESET that the faulty interleaver
check refused, and 11 of its 1,487 checks fail on that copy. The last three
rows of the table are the faults of the third probe that no case found, and
the shift index reduction is still seen only by its assertion.

.. list-table:: Faults that no top-level case found
   :header-rows: 1

   * - Fault
     - Change
     - Outcome
   * - RING_FULL event
     - the event is set in every cycle of a ring-full wait, not at its start
     - found since by ``interrupt_events``
   * - OCC_DONE
     - set by the OKAY response of a summary while the writer is halted
     - found since by ``interrupt_events``
   * - QUEUE_OVERFLOW
     - not set by a commit refused for a full queue
     - found since by ``interrupt_events``
   * - push against a pop
     - a push in the cycle in which the head leaves a full queue is refused
     - fires the assertion ``plw_regs_decode_ahead`` only. The ports cannot
       place a push in that cycle (see *Plaster-WUS verification*,
       Limitations).
   * - abort against early stop
     - a trial whose abort mark and early stop come in the same cycle ends as
       ``EARLY_STOP`` instead of ``ABORTED``
     - not found at the top level, because the skip controller discards
       every outcome of a marked bank. ``make test-list_dec`` finds it with
       two trials that mark the bank in the cycle of the early stop (2 of 663
       checks fail, run at the four-entry CRC queue only).
   * - shortening fill
     - the first shortened position holds 0 instead of +127
     - found since by ``shortened_noisy``, in which three record checks and
       the cycle watchdog fail (4 of 82 checks). ``make test-rate_recover``
       also finds it (137 of 613 checks fail).
   * - common scrambling
     - a common set scrambles with the cell ID also on a CORESET that has a
       scrambling ID of its own
     - found since by ``common_scrambling`` (4 of 82 checks fail), and
       by 11 of the 16 seeds of ``make test-top-random``
   * - ring slot address
     - the slot offset is ORed into ``RING_BASE`` instead of added to it
     - found since by ``ring_offset``, whose base is not a multiple of the
       ring size (15 of 134 checks fail), and by all 16 seeds of
       ``make test-top-random``
   * - shift index check
     - the limit of 274 is also applied to a CORESET that is not interleaved
     - found since by ``registers``, which commits a non-interleaved CORESET
       with ``SHIFT_INDEX`` = 300 (9 of 1,487 checks fail). No seed of
       ``make test-top-random`` finds it

Some faults were found by one case only. The winner among several paths that
pass the CRC was found only by ``two_paths``, the sorter's tie rule only by
``cover_dispositions``, a wake-up flag merged with OR only by the wake-up
cases and two random seeds, and the early CRC check on parity bits where every
RNTI of a candidate has a 0 only by random seeds 1 and 3.

A fourth probe planted 22 faults in the logic that the second decoder core and
cross-carrier scheduling added or changed. These are deliberate test bugs as
well. Each was applied to its own copy of the tree, built there with
``COVER=0`` and never committed, and the product RTL was not changed for any
of them. Each copy ran the cases named in the table below with
``make test-top-<case>`` (``core1-`` marks a run at one core). The copies of
the faults that these cases did not find then ran every case of
``TOP_CASES`` at two cores and, except the three cases that set
``GLOBAL.CORES`` themselves, at one core, which is 131 runs per fault.

.. list-table:: Faults of the fourth probe (deliberate test bugs in copies)
   :header-rows: 1

   * - Probe
     - File
     - Fault
     - Cases run
     - Outcome
   * - C01
     - ``plw_dec_dispatch.sv``
     - a one-core trial may go to the last core instead of core 0
     - ``core1-cores_order``, ``cores_commit``
     - found by both, on the assertion ``plw_dispatch_one_core``
   * - C02
     - ``plw_dec_dispatch.sv``
     - the head context is dispatched without checking that it is still
       bound to a core
     - ``cores_order``, ``throughput_mix``, ``cores_wake``, then every case
     - not found, see below
   * - C03
     - ``plw_rate_recover_pi.sv``
     - the interleaver pattern is written to the contexts whose index
       matches the filled context in bit 0 only
     - ``throughput_mix``, ``cores_order``, ``cores_wake``, ``cell_cif``
     - found by ``cell_cif`` only (7 record checks and the cycle watchdog)
   * - C04
     - ``plw_rate_recover_frozen.sv``
     - the frozen mask is written to the contexts whose index matches in
       bit 0 only
     - ``throughput_mix``, ``cores_order``
     - found by ``cores_order`` on the assertion
       ``plw_rate_recover_info_count``
   * - C05
     - ``plw_rate_recover.sv``
     - a context is filled again while it is valid and not yet released
     - ``cores_order``, ``throughput_mix``
     - found by both, on the assertion ``plw_dispatch_context_held``
   * - C06
     - ``plw_rate_recover.sv``
     - every context RAM takes its read select from core 0
     - ``cores_order``, ``throughput_mix``
     - found by both (11 record checks and the cycle watchdog, and 20
       record checks)
   * - C07
     - ``plw_top.sv``
     - the abort mark reaches core 0 only
     - ``cores_abort``, ``abort``, ``core1-cores_abort``, then every case
     - not found, see below
   * - C08
     - ``plw_top.sv``
     - the interleaver read select of every core is that of core 0
     - ``throughput_mix``, ``cores_order``
     - found by both, on the assertions ``plw_rate_recover_pi_read_valid``
       and ``plw_rate_recover_pi_read_shared``
   * - C09
     - ``plw_cand_gen.sv``
     - M_max is taken over the entries that the cell mask names only
     - ``cell_left_out``, ``cell_mmax``
     - found by both (9 and 6 record checks, each with the cycle
       watchdog)
   * - C10
     - ``plw_cand_gen.sv``
     - the cell mask check starts at entry 2, so an unconfigured entry 1 is
       not refused
     - ``command_checks_cells``, then every case
     - not found, see below
   * - C11
     - ``plw_cand_gen_hash.sv``
     - n_CI is taken with the tag of the previous offset
     - ``cell_wrap``, ``cell_mmax``, ``cell_cif``, ``cell_merge_all``
     - found by ``cell_wrap`` only (15 record checks and the cycle
       watchdog)
   * - C12
     - ``plw_cand_gen_enum.sv``
     - the next entry starts with the first class of the current entry
     - ``cell_split``, ``cell_cif``, ``size_classes_many``
     - found by all three, on the assertion ``plw_enum_count_nonzero``
   * - C13
     - ``plw_cand_gen_list.sv``
     - a duplicate does not add its entry to the cell mask of the earlier
       candidate
     - ``cell_duplicates``, ``cell_merge_all``, ``cell_cif``
     - found by all three (4, 4 and 2 record checks)
   * - C14
     - ``plw_skip_ctrl.sv``
     - the one-core flag of a trial is taken from the command whose
       outcomes are due instead of the command of the trial
     - ``cores_commit``, ``core1-cores_order``, ``cores_order``, then every
       case
     - not found, see below
   * - C15
     - ``plw_skip_ctrl_report.sv``
     - the n_CI values of a DCI item are taken from the command whose
       summary is due instead of the command of the outcome
     - ``cores_commit``, ``cell_cif``, ``cell_split``, then every case
     - not found, see below
   * - C16
     - ``plw_skip_ctrl.sv``
     - the in-flight queue holds 8 trials instead of 16
     - ``throughput_cores``, ``throughput_mix``, ``cores_order``,
       ``cores_backup``, ``cores_wake``, then every case
     - not found, see below
   * - C17
     - ``plw_regs_check.sv``
     - a repeated n_CI is not compared with the entry just below it
     - ``config_checks_cells``
     - found, on the assertion ``plw_regs_check_pass_nci_distinct``
   * - C18
     - ``plw_regs_check.sv``
     - a carrier indicator that ends on the last payload bit is refused
     - ``config_checks_cells``, ``cell_cif``
     - found by both (20 register read checks, and 4 record checks with
       the cycle watchdog)
   * - C19
     - ``plw_dci_extract.sv``
     - a carrier indicator of 0 matches even when the cell mask lacks
       entry 0
     - ``cell_cif``, ``cell_merge_all``, ``cell_duplicates``
     - found by ``cell_cif`` and ``cell_merge_all`` (one record check each)
   * - C20
     - ``plw_dci_extract.sv``
     - the three carrier indicator bits are stored in reverse order
     - ``cell_cif``, ``cell_merge_all``
     - found by both (2 and 1 record checks)
   * - C21
     - ``plw_dci_extract.sv``
     - the mismatch bit is set for a class without ``CIF_VALID``
     - ``cell_cif``, ``cell_merge_all``, ``cell_split``
     - found by ``cell_cif`` and ``cell_split`` (1 and 12 record checks)
   * - C22
     - ``plw_report_wr.sv``
     - the hold-off of every core restarts when core 0 has work
     - ``clock_gating``, ``cores_order``, ``throughput_mix``
     - found by ``clock_gating`` only (20 clock gate checks of core 1)

The cases found 16 of the 22. Six of these stopped on an RTL assertion
before a record differed, and no copy was run again with the assertions off.

C02 and C15 change nothing at the ports, by reading of the RTL and without a
proof. For C02, a context at the dispatch pointer that is still bound must
be held by one core while the other took the three contexts after it. That
core then holds the last of them with its outcome waiting behind two in its
merge buffer, so no core is free to take the context again. This holds for
four contexts and a merge buffer of two. For C15, a DCI item of a command is
made only after the summary of the command ahead of it, and the command whose
summary is due is then the command of the outcome.

C16 costs no figure of the requirement. ``throughput_cores`` and
``throughput_mix`` measured with it the values that *Plaster-WUS
verification* lists for the product (34,664 cycles and 51.0 %), so eight
trials in flight appear to be enough to keep both cores fed.
No case can fail on it without a figure of its own.

C07, C10 and C14 are weaknesses of the top-level cases. C07 leaves an aborted
decode running to its end in core 1. Its outcome is discarded as the
skip controller discards every outcome of a marked bank, and only the time
after the abort changes. That time is not checked at the top level (see
*Plaster-WUS verification*, Limitations). Going by the description of
``cores_abort``, its aborted trials in core 1 are short ones, which end soon
in any case. C10 accepts a command whose cell mask names
an unconfigured entry 1, and ``command_checks_cells`` leaves only entry 3
unconfigured. C14 lets trials of a command committed with ``GLOBAL.CORES`` =
1 run on core 1 while outcomes of an earlier two-core command are still due.
A copy with C14 and a probe in the testbench showed 10 such trials in
``cores_commit``, whose 473 checks all passed. The testbench checks the core
of each trial only in runs at ``GLOBAL.CORES`` = 1 throughout.

The three are now caught by the top-level cases. No RTL copy was run again
for this. Each check was instead shown to fail on a scratch copy of the model
or of the vectors that acts as the faulty design would, and none of these
copies is committed. C10 is caught by ``command_checks_cells``, which now
leaves each of entries 1, 2 and 3 unconfigured in turn. Vectors written by a
copy of the model whose cell mask check skips entry 1 fail 6 record checks
and the cycle watchdog there. C14 is caught by the core epoch check of the
testbench (see *Plaster-WUS verification*, Core of each trial) in
``cores_commit`` and ``cores_switch``. A copy of their vectors that marks the
last two-core command ahead of each switch to one core as a one-core command
makes every hand-over of that command to core 1 fail, 10 in ``cores_commit``
and 4 in ``cores_switch``. Every command of the two cases has an exact trial
count, so a trial of a one-core command that C14 hands to core 1 fails in
the same way. C07 is caught by the ``abortend`` step of
``cores_abort``. A copy of its program that aborts the command ahead, so that
the worst trial in core 1 runs on after the abort, fails the step in both
rounds (729 and 429 cycles after the abort, against the bound of 16).
