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
and task under ``build/formal``, ``FORMAL_JOBS`` tasks at a time (4 by
default), prints a table with one row per property (proof, property, engine,
depth, run time and result) and ends with ``N passed, N failed``. It fails
when any proof fails, stays undecided, runs past its time limit of ten minutes
or cannot run. It stops at once when ``sby``, ``yosys``, ``yosys-abc``,
``yosys-smtbmc``, ``yices-smt2``, ``bitwuzla`` or ``btormc`` is missing, and
it installs nothing. Every task runs in its own directory, because tasks that
share one SymbiYosys prefix also share a status database, which parallel runs
corrupt.

The harnesses are also built with Verilator and driven with random stimulus
by ``make test-formal-sim``, which is part of ``make test``. In that build
every proof property runs as written, and each one also has a concurrent
twin with implications, named in the tables below, which the proof front end
does not take. The random drivers respect the same rules that the proofs
assume. The sorter harness runs at eight, four and two paths, and the
decoder harness runs with the product sorter in place of the free sorter
inputs. A run lasts 20,000 cycles with a reset in the middle of traffic, for
seeds 1 to 3, and fails when an assertion fires or when a harness checks
fewer than 20 transactions.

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
     - Concurrent twin
   * - ``plw_formal_queue_count``
     - the level equals pushes minus pops
     - ``plw_queue_level_tracks``, ``plw_queue_level_drops``,
       ``plw_queue_level_holds``
   * - ``plw_formal_queue_bound``
     - the level never exceeds the depth
     - ``plw_queue_level_bound``
   * - ``plw_formal_queue_valid``
     - ``valid_o`` matches the level, so there is no underflow
     - ``plw_queue_valid_level``
   * - ``plw_formal_queue_full``
     - ``full_o`` matches the level
     - ``plw_queue_full_level``, ``plw_queue_level_full``
   * - ``plw_formal_queue_tracked_held``
     - the tracked entry stays in the queue until it pops
     - ``plw_queue_chosen_in_queue``
   * - ``plw_formal_queue_tracked_pop``
     - it pops when every entry ahead of it has left, with its marker,
       wake-change bit and command unchanged and the expected flushed bit
     - ``plw_queue_chosen_order``, ``plw_queue_chosen_flushed``
   * - ``plw_formal_queue_marker_clean``
     - a tracked commit marker is never flushed
     - ``plw_queue_marker_unflushed``

A lost entry fails the tracked pop or the level, a duplicated entry moves
every later entry out of its place, and a reordered entry pops at the wrong
count. The proof uses the property directed reachability engine
(``abc pdr``), so it holds for all time, at depths of 3 and 4. Depth 3 covers
the pointer wrap of a depth that is not a power of two. The product depth of
8 also passes when its task is run on its own with ``sby``, but that took 9
minutes on the shared machine, so it is not part of ``make formal``.

Path-metric sorter
------------------

The harness (``plw_pm_sort_formal``) instantiates ``plw_pm_sort``, delays
the request by the sorter latency and judges the result with a reference that
does not sort:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_sort_latency``
     - a result appears exactly two cycles after each request
     - ``plw_sort_latency``, ``plw_sort_no_spurious``
   * - ``plw_formal_sort_count``
     - the first min(L, number of valid candidates) survivors are valid and
       the rest are not
     - ``plw_sort_count``
   * - ``plw_formal_sort_member``
     - every survivor is a valid candidate and carries its metric
     - ``plw_sort_member``
   * - ``plw_formal_sort_order``
     - survivors rise strictly in (metric, candidate index)
     - ``plw_sort_order``
   * - ``plw_formal_sort_best``
     - every candidate left out sorts behind the last survivor
     - ``plw_sort_best``

Together these say that the survivors are the L best candidates in order,
with ties broken by the lower candidate index. The parent path and the bit
are the upper bits and the lowest bit of the candidate index (2 × path +
bit), so the index fixes both. Metrics are free 12-bit values in every task.

.. list-table::
   :header-rows: 1

   * - Task
     - Sorter built for
     - Run-time list size and candidates
   * - ``list2``
     - two paths (``LIST_MAX`` = 2), four candidates
     - any list size up to 2, any candidate set
   * - ``list4``
     - four paths, eight candidates
     - any list size up to 4, any candidate set
   * - ``product2``
     - eight paths, 16 candidates
     - list size 2, only the first four candidates present
   * - ``product4``
     - eight paths, 16 candidates
     - list size 4, only the first eight candidates present

Every task uses k-induction with k = 4, which is enough because a result
depends only on the request two cycles earlier. List size 8 at the product
size is not proved. Its k-induction with k = 6 was stopped undecided after 28
minutes in the base case, and a bounded run to depth 5 with ``sby``, the
first depth that holds a complete result, was still unsolved after 5 minutes. List size 8 is
checked only by the harness simulation and by the decoder tests.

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
came before the abort took effect. The abort takes effect when the skip
controller marks the occasion's bank to the decoder before the bank is loaded
with a later command, which can happen before the occasion's summary item
leaves. The checker also requires every trial of the occasion to carry that
bank.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_skip_summary_order``, ``plw_formal_skip_summary_once``
     - summaries come out in command order and only for accepted commands, so
       each command gets exactly one
     - ``plw_skip_summary_in_order``
   * - ``plw_formal_skip_trial_once``
     - only a normal candidate of an accepted command is issued, at most once
     - ``plw_skip_trial_once``
   * - ``plw_formal_skip_outcome_once``
     - each issued trial returns at most once
     - ``plw_skip_outcome_once``
   * - ``plw_formal_skip_disposition``
     - the summary gives each candidate exactly the disposition its history
       allows, with status ``ABORTED`` after an abort
     - ``plw_skip_disposition``
   * - ``plw_formal_skip_drained``
     - no trial of the occasion is still in flight at its summary
     - ``plw_skip_disposition``
   * - ``plw_formal_skip_trial_depth``
     - the decoder abstraction never holds more than eight trials
     - ``plw_skip_trial_room``

The allowed disposition is ``DUPLICATE`` or ``INFEASIBLE`` for those kinds,
the result of a returned outcome that the abort did not overtake, ``ABORTED``
for the rest of an aborted occasion, ``FOUND``, ``BUDGET`` or ``WINDOW`` only
for an untried wake-up candidate, and no disposition for every entry past the
last candidate or in a command that failed its checks. The proof is bounded
to 16 cycles from reset (``abc bmc3``) because the unit holds two 96-entry
tables. A cover task (``btor btormc``) shows how deep the bound reaches: a
summary with a decoded candidate is reached at cycle 14, one with a skipped
wake-up candidate at cycle 14 and one of an aborted occasion with an issued
trial at cycle 11. The 16-cycle bound therefore checks every disposition of
at least one whole occasion of each kind.

Decoder stop
------------

The harness (``plw_list_dec_formal``) instantiates ``plw_list_dec`` with two
paths and constrains every context to N = 32 and a list size of 1 or 2. The
sorter, the CRC check, the context data, the abort marks of the two banks
and the outcome handshake are free inputs, so the proof holds for any
behaviour of those units. Each context is
held until the decoder releases it.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_dec_stop_bound``
     - after an abort of the running trial (its bank marked) or an early
       stop, the outcome is presented within 16 cycles, the bound of the
       interface specification
     - ``plw_dec_stop_bound``
   * - ``plw_formal_dec_busy_tracks``
     - the decoder is busy exactly from taking a context to handing over its
       outcome
     - none, the property itself runs in simulation
   * - ``plw_formal_dec_outcome_tag``
     - the outcome carries the tag of the trial that was started
     - ``plw_dec_outcome_own_tag``

The proof is bounded to 24 cycles from reset (``smtbmc yices``). A cover task
shows that a running trial can be aborted and its outcome presented within
that bound. A k-induction run with k = 20 was stopped undecided after about
six minutes and is not part of ``make formal``.

Results
-------

The figures below were measured by ``make formal`` with ``FORMAL_JOBS=4`` on
the shared eight-core machine, at a load average of 3 to 5. The ten tasks
took 277 seconds in all, set by the decoder task, which ran for its whole
length. Each time is the task's own wall-clock time. An earlier run at a
load average of about 14 took 279 seconds, with each task within 10 seconds
of the times below.

.. list-table:: Proof results (``make formal``)
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Time
     - Result
   * - occasion queue, depth 3
     - ``abc pdr``
     - unbounded
     - 13 s
     - pass, all seven properties
   * - occasion queue, depth 4
     - ``abc pdr``
     - unbounded
     - 21 s
     - pass, all seven properties
   * - sorter, two paths, L = 1 and 2
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 2 s
     - pass, all five properties
   * - sorter, four paths, L = 1 to 4
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 27 s
     - pass, all five properties
   * - sorter, eight paths, L = 2
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 6 s
     - pass, all five properties
   * - sorter, eight paths, L = 4
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 19 s
     - pass, all five properties
   * - candidate dispositions
     - ``abc bmc3``
     - bounded, 16 cycles
     - 80 s
     - no counterexample, all seven properties
   * - candidate dispositions, cover
     - ``btor btormc``
     - 16 cycles
     - 86 s
     - all three covers reached, at cycles 11 and 14
   * - decoder stop
     - ``smtbmc yices``
     - bounded, 24 cycles
     - 277 s
     - no counterexample, all three properties
   * - decoder stop, cover
     - ``smtbmc yices``
     - 24 cycles
     - 44 s
     - both covers reached, at cycles 4 and 5

The run ends with 49 passed, 0 failed. ``make test-formal-sim`` passes on
seeds 1 to 3, with every harness, the decoder harness included, checking
well over 20 transactions.

What the proofs leave out
-------------------------

The queue proof takes the register block's rules as assumptions and does
not prove that ``plw_regs`` keeps them, and it runs at depths 3 and 4, not at
the product depth of 8. The sorter proof covers the sorter alone, not the
decoder's use of its result, and list size 8 at the product size is checked
only in simulation. The disposition proof is bounded to 16 cycles and uses at
most three candidates per occasion, two-bit window tags and abort tags, and
only the wake-up fields that change the issue order, so a fault that needs a
longer run or more candidates is not found. It does not check the wake-up
decision itself or the DCI items.

Only the stop bound of a decode is proved: after an abort or an early stop,
the outcome comes within 16 cycles, in a run bounded to 24 cycles from reset
with N = 32 and list sizes 1 and 2. The time a whole decode takes, at most
1,250 cycles for the worst trial, is not proved. Bounding it needs the full
datapath, the schedule and the CRC check at a depth of several hundred
cycles, which is far beyond what the engines reach here, so the decode
length is measured in simulation (``make test-list_dec``). Note also that
N = 32 cannot carry a DCI, whose K is at least 36, so the smallest real code
is N = 64.
