Plaster-WUS formal proofs
=========================

The formal proofs cover what simulation misses most easily: entries lost,
duplicated or reordered in the occasion queue, a wrong survivor in the
path-metric sorter, a candidate left without a disposition or given two, and
a decode that does not stop. Each proof is a SymbiYosys run on a harness in
``dv/formal`` that instantiates one unit and adds checker logic around it.
Every result in this document was measured by ``make formal``.

Running the proofs
------------------

You run every proof with ``make formal``. The target runs each ``.sby`` file
and task under ``build/formal``, prints a table with one row per property
(proof, property, engine, depth and result) and ends with
``N passed, N failed``. It fails when any proof fails, stays undecided or
cannot run. It is not part of ``make test`` because some proofs take
minutes.

The harnesses are also built with Verilator and driven with random stimulus
by ``make test-formal-sim``, which is part of ``make test``. In that build
each property is checked as a concurrent assertion with implications, as
Verilator takes them, and the random drivers respect the same rules that the
proofs assume. The simulation also runs the decoder harness with the product
sorter in place of the free sorter inputs. A run lasts 20,000 cycles with a
reset in the middle of traffic, for seeds 1 to 3, and fails when an assertion
fires or when a harness checks fewer than 20 transactions.

Yosys reads each unit separately from its harness, with the unit's own
assertions ignored, because those use implications that the Yosys front end
does not take in a proof. The harness properties are therefore written as
immediate assertions or as a clocked ``assert property`` of one expression.
Every harness starts in reset.

Occasion queue
--------------

The harness (``plw_regs_queue_formal``) drives ``plw_regs_queue`` as the
register block does: no push while the queue is full, and every pushed entry
has its flushed bit clear. Pushes, flushes, pops and entry contents are
otherwise free. The checker counts entries and tracks one chosen entry. Any
push can be chosen while no entry is tracked, so the proof covers every
position in the push sequence. For the tracked entry the checker keeps the
number of entries ahead of it and the flushed bit that it must carry, which
is set by a flush while the entry waits and never for a commit marker.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plw_formal_queue_count``
     - the level equals pushes minus pops
   * - ``plw_formal_queue_bound``
     - the level never exceeds the depth
   * - ``plw_formal_queue_valid``, ``plw_formal_queue_full``
     - ``valid_o`` and ``full_o`` match the level, so there is no underflow
   * - ``plw_formal_queue_tracked_held``
     - the tracked entry stays in the queue until it pops
   * - ``plw_formal_queue_tracked_pop``
     - it pops when every entry ahead of it has left, with its marker,
       wake-change bit and command unchanged and the expected flushed bit
   * - ``plw_formal_queue_marker_clean``
     - a tracked commit marker is never flushed

A lost entry fails the tracked pop or the level, a duplicated entry moves
every later entry out of its place, and a reordered entry pops at the wrong
count. The proof uses the property directed reachability engine
(``abc pdr``), so it holds for all time, at the product depth of 8 and at a
depth of 4.

Path-metric sorter
------------------

The harness (``plw_pm_sort_formal``) instantiates ``plw_pm_sort`` at the
product size (eight survivors, 16 candidates), delays the request by the
sorter latency and judges the result with a reference that does not sort:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plw_formal_sort_latency``
     - a result appears exactly two cycles after each request
   * - ``plw_formal_sort_count``
     - the first min(L, number of valid candidates) survivors are valid and
       the rest are not
   * - ``plw_formal_sort_member``
     - every survivor is a valid candidate and carries its metric
   * - ``plw_formal_sort_order``
     - survivors rise strictly in (metric, candidate index)
   * - ``plw_formal_sort_best``
     - every candidate left out sorts behind the last survivor

Together these say that the survivors are the L best candidates in order,
with ties broken by the lower candidate index. The parent path and the bit
are the upper bits and the lowest bit of the candidate index (2 × path +
bit), so the index fixes both. Task ``list2`` fixes the run-time list size at
2 with only the first four candidates present, task ``list4`` at 4 with the
first eight, and task ``list8`` at 8 with any of the 16 candidates present.
All three use k-induction with k = 6, so the base case sees two complete
results from reset. Metrics are free 12-bit values in every task.

Candidate dispositions
----------------------

The harness (``plw_skip_ctrl_formal``) surrounds ``plw_skip_ctrl`` with an
abstract candidate generator and an abstract decoder. The generator sends up
to three candidates per occasion with a free kind (normal, duplicate or
infeasible) and wake-up flag, then the occasion information with a free
status and free wake-up fields, and numbers the occasion tags in order. The
decoder answers every issued trial in issue order after a free delay with a
free result and a free choice between the PS-RNTI entry and a plain RNTI.
Report items, the decision queue space and aborts are free.

The checker follows one chosen occasion and records, per candidate, its kind,
whether it was issued, whether its outcome returned and whether that outcome
came before the abort took effect.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plw_formal_skip_summary_order``, ``plw_formal_skip_summary_once``
     - summaries come out in command order and only for accepted commands, so
       each command gets exactly one
   * - ``plw_formal_skip_trial_once``
     - only a normal candidate of an accepted command is issued, at most once
   * - ``plw_formal_skip_outcome_once``
     - each issued trial returns at most once
   * - ``plw_formal_skip_disposition``
     - the summary gives each candidate exactly the disposition its history
       allows, with status ``ABORTED`` after an abort
   * - ``plw_formal_skip_drained``
     - no trial of the occasion is still in flight at its summary
   * - ``plw_formal_skip_trial_depth``
     - the decoder abstraction never holds more than eight trials

The allowed disposition is ``DUPLICATE`` or ``INFEASIBLE`` for those kinds,
the result of a returned outcome that the abort did not overtake, ``ABORTED``
for the rest of an aborted occasion, ``FOUND``, ``BUDGET`` or ``WINDOW`` only
for an untried wake-up candidate, and no disposition for every entry past the
last candidate or in a command that failed its checks. The proof is bounded
(``abc bmc3``) because the unit holds two 96-entry tables. A cover task shows
how deep the bound reaches: a summary with a decoded candidate, one with a
skipped wake-up candidate and one of an aborted occasion with an issued trial.

Decoder stop
------------

The harness (``plw_list_dec_formal``) instantiates ``plw_list_dec`` with two
paths and constrains every context to N = 32 and a list size of 1 or 2. The
sorter, the CRC check, the context data and the outcome handshake are free
inputs, so the proof holds for any behaviour of those units. Each context is
held until the decoder releases it.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plw_formal_dec_stop_bound``
     - after an abort of the running trial or an early stop, the outcome is
       presented within 16 cycles, the bound of the interface specification
   * - ``plw_formal_dec_busy_tracks``
     - the decoder is busy exactly from taking a context to handing over its
       outcome
   * - ``plw_formal_dec_outcome_tag``
     - the outcome carries the tag of the trial that was started

The proof is bounded to 24 cycles from reset (``smtbmc yices``). A cover task
shows that a running trial can be aborted and its outcome presented within
that bound. A k-induction run with k = 20 was stopped undecided after about
six minutes and is not part of ``make formal``.

Results
-------

.. list-table:: Proof results (``make formal``)
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Result
   * - occasion queue, depth 4 and depth 8
     - ``abc pdr``
     - unbounded
     - pass, all seven properties
   * - sorter, L = 2 and L = 4
     - ``smtbmc bitwuzla``
     - k-induction, k = 6
     - pass, all five properties
   * - sorter, L = 8
     - ``smtbmc bitwuzla``
     - k-induction, k = 6
     - undecided, stopped after 28 minutes in the base case
   * - candidate dispositions
     - ``abc bmc3``
     - bounded, 20 cycles
     - no counterexample, all seven properties
   * - candidate dispositions, cover
     - ``smtbmc yices``
     - 20 cycles
     - all three covers reached, at cycles 11 and 14
   * - decoder stop
     - ``smtbmc yices``
     - bounded, 24 cycles
     - no counterexample, all three properties
   * - decoder stop, cover
     - ``smtbmc yices``
     - 24 cycles
     - both covers reached, at cycles 4 and 5

The covers show that the bounded proofs reach the behaviour they check. A
summary of an occasion with a decoded candidate, with a skipped wake-up
candidate and with an abort after an issue is reached by cycle 14, so the
20-cycle bound checks every disposition of at least one whole occasion.

With nine tasks in parallel on a shared eight-core machine, the queue proof
at depth 8 took 16 minutes and the disposition proof and its cover 20 minutes
each. The L = 8 sorter task did not finish, so ``make formal`` ends with
39 passed and 5 failed (the five properties of that task) and fails.

Before the decoder harness was added to ``make test-formal-sim``, the queue,
sorter and skip controller harnesses ran 20,000 cycles clean on all three
seeds. With the decoder harness, the run stops on the decoder's own assertion
``plw_dec_event_hold`` on every seed: when an abort or an early stop arrives
while a CRC event waits for ``crc_event_ready_i``, the decoder withdraws the
event, which that assertion forbids. The target fails until either the
assertion or the decoder is changed.

What the proofs leave out
-------------------------

The queue proof takes the register block's rules as assumptions and does
not prove that ``plw_regs`` keeps them. The sorter proof covers the sorter
alone, not the decoder's use of its result. The disposition proof is bounded
and uses at most three candidates per occasion, two-bit window tags and
abort tags, and only the wake-up fields that change the issue order, so a
fault that needs a longer run or more candidates is not found. It does not
check the wake-up decision itself or the DCI items.

The time a whole decode takes is not proved. Bounding it needs the full
datapath, the schedule and the CRC check at a depth of several hundred
cycles, which is far beyond what the engines reach here, so the decode
length is measured in simulation (``make test-list_dec``) and the proof
covers only the stop bound. Note also that N = 32 cannot carry a DCI, whose
K is at least 36, so the smallest real code is N = 64.
