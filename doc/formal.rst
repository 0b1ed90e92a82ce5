Plaster-WUS formal proofs
=========================

The formal proofs target the faults that simulation misses most easily.
These are entries lost, duplicated or reordered in the occasion queue, a
wrong survivor in the path-metric sorter, a candidate left without a
disposition or given two, and a decode that does not stop or runs past its
bound. Each proof is a SymbiYosys run on a harness in ``dv/formal``, which
instantiates one unit and adds checker logic around it. The proof results
in this document were measured by ``make formal``. The runs on faulty copies
and the runs that ``make formal`` does not include were made with ``sby``
directly, as each of them says.

Running the proofs
------------------

You run all proofs with ``make formal``. The target runs each ``.sby`` file
and task under ``build/formal``, ``FORMAL_JOBS`` tasks at a time (4 by
default). It prints a table with one row per property (proof, property,
engine, depth, run time and result) and ends with ``N passed, N failed``.
Where a task has an SMT model, its rows are the harness properties that the
model holds, because one harness can select its properties per task. The
target fails when any proof fails, stays undecided, runs past its time limit
of ten minutes or cannot run. If ``sby``, ``yosys``, ``yosys-abc``,
``yosys-smtbmc``, ``yices-smt2``, ``bitwuzla`` or ``btormc`` is missing, it
stops at once, and it installs nothing. Each task runs in a separate
directory, because tasks that share one SymbiYosys prefix also share a status
database, which parallel runs corrupt.

You can also run the harnesses in simulation with ``make test-formal-sim``,
which is part of ``make test``. It builds them with Verilator and drives them
with random stimulus. In that build each proof property runs as written, and
each one also has a concurrent twin with implications, named in the tables
below, which the proof front end does not accept. The random drivers respect
the same rules that the proofs assume. The sorter harness runs at eight, four
and two paths. The decoder stop harness replaces the free sorter inputs with
the product sorter, and the instruction cost harness does the same at eight
paths with N from 32 to 512. The walker harness gets random code sizes,
frozen masks and stops. Each run lasts 20,000 cycles with a reset in the
middle of traffic and is repeated for seeds 1 to 3. A run fails when an
assertion fires or when a harness checks fewer than 20 transactions.

Yosys reads each unit separately from its harness and ignores the assertions
of the unit, because those use implications that the Yosys front end does not
accept in a proof. The harness properties are therefore written as immediate
assertions or as a clocked ``assert property`` of one expression. All
harnesses start in reset. For their lemmas, the sorter, walker and
instruction cost proofs also read internal signals of their unit (the compare
stage and ranks of the sorter, the position of the walker, and the state and
counters of the decoder). The ``expose`` pass of Yosys makes these signals
ports of the unit before the harness is read. In simulation the harness reads
them by hierarchical name.

Occasion queue
--------------

The harness (``plw_regs_queue_formal``) drives ``plw_regs_queue`` as the
register block does. It does not push while the queue is full, and each
pushed entry has its flushed bit clear. Otherwise pushes, flushes, pops and
entry contents are free. The checker counts entries and tracks one chosen
entry. While no entry is tracked, any push can be chosen, and the proof
therefore covers all positions in the push sequence. For the tracked entry,
the checker keeps the number of entries ahead of it and the flushed bit that
it must carry. That bit is set by a flush while the entry waits, and never
for a commit marker.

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
     - ``valid_o`` matches the level, which rules out underflow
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

A lost entry fails the tracked pop or the level. A duplicated entry moves all
later entries out of place, and a reordered entry pops at the wrong count. The
proof uses the property directed reachability engine (``abc pdr``) at queue
depths of 3, 4 and 8, and it therefore holds for all time. Depth 8 is the
product depth, and depth 3 covers the pointer wrap of a depth that is not a
power of two. The depth 8 task was shown to fail on a copy of the queue in
which a flush leaves the entry in slot 6 unmarked, a slot that the smaller
depths do not have. Run with ``sby``, it found the tracked pop wrong at
cycle 10 within 26 seconds.

Path-metric sorter
------------------

The harness (``plw_pm_sort_formal``) instantiates ``plw_pm_sort``, delays
the request by the sorter latency and judges the result against a reference
that does not sort.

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
     - each survivor is a valid candidate and carries its metric
     - ``plw_sort_member``
   * - ``plw_formal_sort_order``
     - survivors rise strictly in (metric, candidate index)
     - ``plw_sort_order``
   * - ``plw_formal_sort_best``
     - each candidate left out sorts behind the last survivor
     - ``plw_sort_best``

Together these properties say that the survivors are the L best candidates
in order, with ties broken by the lower candidate index. The candidate index
is 2 × path + bit, with the parent path in the upper bits and the bit in the
lowest bit, and the index therefore fixes both. Metrics are free 12-bit
values in all tasks.

.. list-table::
   :header-rows: 1

   * - Task
     - Sorter built for
     - Run-time list size and candidates
     - Properties
   * - ``list2``
     - two paths (``LIST_MAX`` = 2), four candidates
     - any list size up to 2, any candidate set
     - the five above
   * - ``list4``
     - four paths, eight candidates
     - any list size up to 4, any candidate set
     - the five above
   * - ``product2``
     - eight paths, 16 candidates
     - list size 2, only the first four candidates present
     - the five above
   * - ``product4``
     - eight paths, 16 candidates
     - list size 4, only the first eight candidates present
     - the five above
   * - ``list8``
     - eight paths, 16 candidates
     - any list size up to 8, any candidate set
     - the five above, with the rank facts below assumed
   * - ``rank_order``
     - eight paths, 16 candidates
     - any list size up to 8, any candidate set
     - ``plw_formal_sort_rank_order``
   * - ``rank_count``
     - eight paths, 16 candidates, comparison flags free
     - any candidate set
     - ``plw_formal_sort_rank_grows``, ``plw_formal_sort_rank_range``

The first four tasks prove the five properties directly, by k-induction
with k = 4, which is enough because a result depends only on the request two
cycles earlier. The same direct proof at list size 8 with 16 candidates stays
undecided. Run alone with ``sby``, it was stopped in the base case after 28
minutes, and with metrics held below 16 its induction step was still unsolved
after 4 minutes with either ``bitwuzla`` or ``yices``. The step that the
solvers cannot take is a count. Sixteen ranks that differ and all lie below 16
must take every value from 0 to 15, and SAT solvers find no short proof of
such a pigeonhole argument. The proof at eight paths is therefore split into
the last three tasks, which share the harness and select their part with its
``PART`` parameter.

The rank facts concern the compare stage of the sorter. Its flag
``before_q[i][j]`` is set when candidate j sorts ahead of candidate i, and
the rank of candidate i is the number of flags set in row i. The ``expose``
pass makes the flags, the stage registers and the ranks ports of the unit.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_sort_rank_order``
     - each flag is set exactly when candidate j is valid and sorts ahead of
       candidate i in (metric, candidate index)
     - ``plw_sort_rank_order``
   * - ``plw_formal_sort_rank_grows``
     - among valid candidates, the rank rises along the flags
     - ``plw_sort_rank_grows``
   * - ``plw_formal_sort_rank_range``
     - the rank of a valid candidate is below the number of valid candidates
     - ``plw_sort_rank_range``

In ``rank_count`` the ``cutpoint`` pass of Yosys cuts the flags from the
comparators, so that they load free values. The harness assumes only that
they form a strict total order on the valid candidates and that no flag
points to an invalid one. The order on (metric, index) pairs is such an
order, because no two candidates share an index. By
``plw_formal_sort_rank_order``, every flag pattern that the sorter loads is
therefore one that ``rank_count`` covers.

``list8`` assumes four facts in every cycle in which the compare stage holds
a request: the three properties above, and that every rank below the number
n of valid candidates belongs to a valid candidate. The fourth is not proved
by a solver. It follows from the rise and range of the ranks, because ranks
that rise along a total order differ, and n different ranks below n take
every value. Each assumed fact holds in every reachable state, so assuming it
removes no behaviour of the sorter, and the five properties proved in
``list8`` hold for the sorter itself. The simulation build asserts all four
facts and the total order (``plw_sort_rank_total``, ``plw_sort_rank_onto``).

The rank tasks use k-induction with k = 3 and ``list8`` with k = 4. Each task
was shown to fail on a copy of the sorter with one change, applied to the copy
only and run with ``sby``. A copy that swaps the survivors of ranks 6 and 7 at
eight paths fails ``plw_formal_sort_order`` in ``list8``. A copy in which
equal metrics put neither candidate ahead fails
``plw_formal_sort_rank_order``, and a copy whose rank leaves out the last
candidate fails ``plw_formal_sort_rank_grows``. In each case the induction
step failed within 10 seconds. The proof script of ``make formal``, run on the
first copy, reported ``list8`` as failed. Bounded runs from reset found the
three faults at cycles 4, 3 and 3. A fault in the flags or the ranks is found
by the rank tasks and not by ``list8``, whose assumptions exclude the states
such a fault produces. A bounded run of ``list8`` on the copy with the
equal-metric fault found nothing in 5 minutes.

Candidate dispositions
----------------------

The harness (``plw_skip_ctrl_formal``) surrounds ``plw_skip_ctrl`` with an
abstract candidate generator and an abstract decoder. The generator sends up
to three candidates per occasion, each with a free kind (normal, duplicate or
infeasible) and wake-up flag, followed by the occasion information with a
free status and free wake-up fields. It numbers the occasion tags in order.
The decoder answers each issued trial in issue order after a free delay, with
a free result and a free choice between the PS-RNTI entry and a plain RNTI.
Report items, the decision queue space and aborts are free.

The checker follows one chosen occasion and records for each candidate its
kind, whether it was issued, whether its outcome returned and whether that
outcome came before the abort took effect. The abort takes effect when the
skip controller marks the bank of the occasion to the decoder before the bank
is loaded with a later command. This can happen before the summary item of
the occasion leaves. The checker also requires all trials of the occasion to
carry that bank.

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
     - the decoder abstraction never holds more than sixteen trials
     - ``plw_skip_trial_room``

The allowed disposition depends on the history of the candidate:

* A duplicate or infeasible candidate gets ``DUPLICATE`` or ``INFEASIBLE``
  for its kind.
* A candidate whose outcome returned without being overtaken by the abort
  gets the result of that outcome.
* The rest of an aborted occasion gets ``ABORTED``.
* Only an untried wake-up candidate can get ``FOUND``, ``BUDGET`` or
  ``WINDOW``.
* An entry past the last candidate or in a command that failed its checks
  gets no disposition.

The proof is bounded to 16 cycles from reset (``abc bmc3``) because the unit
holds two 96-entry tables. A cover task (``btor btormc``) shows how deep the
bound reaches. It reaches a summary with a decoded candidate at cycle 14, one
with a skipped wake-up candidate at cycle 14 and one of an aborted occasion
with an issued trial at cycle 11. The 16-cycle bound therefore checks all
dispositions of at least one whole occasion of each kind.

Decoder stop
------------

The harness (``plw_list_dec_formal``) instantiates ``plw_list_dec`` with two
paths and constrains each context to N = 32 and a list size of 1 or 2. The
sorter, the CRC check, the context data, the abort marks of the two banks and
the outcome handshake are free inputs, and the proof therefore holds for any
behaviour of those units. Each context is held until the decoder releases it.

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
     - none (the property itself runs in simulation)
   * - ``plw_formal_dec_outcome_tag``
     - the outcome carries the tag of the trial that was started
     - ``plw_dec_outcome_own_tag``

The proof is bounded to 24 cycles from reset (``smtbmc yices``). A cover task
shows that a running trial can be aborted and its outcome presented within
that bound. A k-induction run with k = 20 was stopped undecided after about
six minutes and is not part of ``make formal``.

Decoder schedule
----------------

The harness (``plw_list_dec_sched_formal``) drives the schedule walker
(``plw_list_dec_sched``) alone, in the way the decoder does. A walk starts
only when the previous one has ended or stopped, and the code size and frozen
mask stay fixed until the next start. The code size is any N from 32 to 512,
and the frozen mask, the stops and the instruction handshake are free. The
checker counts the f steps, g steps and nodes of each walk and adds up the
sizes of its nodes.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_walk_split_bound``
     - a walk issues at most N − 1 f steps
     - ``plw_walk_length``
   * - ``plw_formal_walk_length``
     - a walk issues at most 3N − 2 steps and nodes before its end
     - ``plw_walk_length``
   * - ``plw_formal_walk_end_counts``
     - when the end is offered, the walk has issued as many g steps as f
       steps, one node more than f steps, and nodes whose sizes add up to N
     - ``plw_walk_end_counts``
   * - ``plw_formal_walk_offers``
     - while a walk runs, an instruction is on offer in every cycle except
       the first after the start
     - ``plw_walk_offers_start``, ``plw_walk_offers_next``
   * - ``plw_formal_walk_instr_range``
     - a step writes a stage below n = log2 N, and a node lies at stage n or
       below and, unless it is the last, returns to a stage below n
     - ``plw_walk_instr_range``, ``plw_walk_node_range``
   * - ``plw_formal_walk_quiet``
     - after the end is taken or a stop, nothing is offered until the next
       start
     - ``plw_walk_quiet``

Four more assertions (``plw_formal_walk_visit``, ``plw_formal_walk_right``,
``plw_formal_walk_done`` and ``plw_formal_walk_end_last``) tie the counts to
the position of the walker (the first code index and stage of the next node),
so that the properties above are inductive. In the all-split tree the walk
reaches the node at index i and stage s after 3i + (n − s) − popcount(i)
instructions, and a walk with larger nodes issues fewer.

The proof uses k-induction with k = 3 (``smtbmc yices``) and therefore holds
for all time, for any N from 32 to 512 and any frozen mask. A cover task
reaches the end of a walk with three or more splits at cycle 14.

Each property was shown to fail on a copy of the walker with one line
changed. When the end test compares against N / 2, the induction step fails
and ``make formal`` would report the task as failed. With the four lemmas and
the range property removed, a bounded run finds the end counts wrong at cycle
6. A walker whose f step keeps its stage breaks the split bound at cycle 35 in
a bounded run restricted to N = 32. A walker that stops advancing its
position breaks the length property and its twin. A bounded run to the depth
that this fault needs did not finish within ten minutes, and the fault was
therefore shown in simulation, where the twin fired after 130 cycles. Other
one-line changes break the offer, range and quiet properties within 6 cycles.

Decoder instruction cost
------------------------

The harness (``plw_list_dec_step_formal``) instantiates ``plw_list_dec``
with eight paths, the product size. Each context carries any N from 32 to
512 and any list size up to 8 and is held until the decoder releases it, as
in the decoder stop harness. The sorter, the CRC check, aborts, early stops
and the outcome handshake are free. The only path-state signal that the
control reads (whether a node has decoded bits to send) is cut to a free
input. The rest of the datapath drops out because nothing that is checked
depends on it. The proof therefore holds for any LLRs, metrics and decoded
bits.

The checker latches each instruction in the cycle in which the decoder takes
it from the walker, and counts cycles until the next instruction is taken or
the outcome is presented. It leaves out the cycles in which the CRC check
holds the decoder (an event not accepted, or the final result not yet
returned) and those in which the walker has no instruction on offer. The
cycles from a trial start to its first instruction are counted in the same
way. The instruction ranges of ``plw_formal_walk_instr_range`` are taken as
an assumption here. The walker proof discharges it, because the decoder
starts a walk only in a trial start and holds the context until the outcome.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Concurrent twin
   * - ``plw_formal_dec_instr_cost``
     - each step and node ends within its cost in the instruction cost
       table of the decoder algorithm document, dispatch included. The end
       instruction ends within three cycles (dispatch, finish event and
       result), and a trial start within one cycle.
     - ``plw_dec_instr_cost``

Seven more assertions (``plw_formal_dec_cost_state``,
``plw_formal_dec_cost_trial``, ``plw_formal_dec_cost_step``,
``plw_formal_dec_cost_read``, ``plw_formal_dec_cost_split``,
``plw_formal_dec_cost_end`` and ``plw_formal_dec_cost_finish``) tie the count
to the state, row phase and split counter of the decoder, so that the property
is inductive. In simulation, ``plw_dec_walker_range`` checks the assumption on
the instruction ranges.

The node end in the cost table takes 2^(u − 4) cycles when the node that
follows lies at a stage u above 4, and one cycle otherwise or for the last
node. The proof uses k-induction with k = 3 (``smtbmc yices``) for any N
from 32 to 512 and any list size from 1 to 8. A cover task shows that the
costs are reached exactly, for a node with a selection at cycle 15 and for a
root step at cycle 9.

On copies of the decoder with one more cycle in each node analysis, one
more selection per node or one more cycle in the root step, the induction
step fails. With the lemmas removed, bounded runs at N = 32 find the first
two at cycles 13 and 16, and the concurrent twin fires in simulation on the
first.

Decode length
-------------

A decode runs from the cycle in which the decoder takes a context to the
cycle in which it presents the outcome. The two proofs above bound its length
in cycles by

   2 + Σ cost + 3 + H

where the first term counts one cycle for the start and at most one without
an instruction on offer (by ``plw_formal_walk_offers``, and because the
decoder takes the next instruction at least one cycle after the previous
one). Σ cost is the sum of the costs of the steps and nodes, the next term
counts three cycles for the end instruction, and H is the number of cycles in
which the CRC check holds the decoder.

The walker proof fixes the shape of the schedule. A walk with S splits has S
f steps, S g steps and S + 1 nodes, with S ≤ N − 1 and node sizes that add up
to N. A node makes at most one selection per code position. Replacing a node
by an all-split subtree over the same positions therefore never lowers the
sum, and the all-split schedule of N single-position nodes is the most
expensive one. Each of its nodes costs 9 cycles at L ≥ 2 (dispatch, four for
the analysis, three for the selection and one for the node end) and 6 at
L = 1. The exception is the node that ends the left half at N = 64, which
returns to stage 5 in two cycles. Each f or g step costs 2 cycles, except the
two at the root, which cost N / 16 + 2 each.

.. list-table:: Decode bound, context hand-over to outcome, without CRC holds
   :header-rows: 1

   * - N
     - L
     - Proved bound
     - Budget
   * - 32
     - 1
     - 325
     - 1,250
   * - 32
     - 2 to 8
     - 421
     - 1,250
   * - 64
     - 1
     - 650
     - 1,250
   * - 64
     - 2 to 8
     - 842
     - 1,250

For N = 64, the smallest code that can hold K = 36, this leaves 408 cycles of
the budget for H, although rate recovery never chooses N below 128. H itself
is not bounded by a proof, because the CRC check is free in these harnesses.
Its queue applies one permutation or one decoded bit per cycle, and the final
check waits for it to drain.

The same argument gives 6,838 cycles at N = 512 for an arbitrary frozen
mask. That is far above the 1,250-cycle budget, and the argument therefore
does not bound the worst trial. The decoder only sees the legal codes of the
decoder algorithm document (section Legal codes), which use N = 128 to 512
and have far fewer splits than the all-split tree. Summed over the schedule
of the reference model, the proved costs of the worst of them (A = 140 at
aggregation level 8 or 16, with 50 splits and 51 nodes) come to 732, 801, 927
and 1,053 cycles at L = 1, 2, 4 and 8, and no legal code sums to more. Each
legal code therefore takes at most 1,053 + H cycles at L = 8, which is below
the budget while H stays below 197 cycles.

This rests on two points that are not proved. The first is that the walker
issues exactly the schedule of the model. ``make test-list_dec-codes`` checks
this instruction by instruction for each legal code in simulation. Because
the walker restarts at each trial start and reads nothing but N, the frozen
mask and the handshake, one walk per code covers it. The second point is the
bound on H. The same target measured H at 15 cycles or fewer at L = 8 (28 at
L = 1), with one payload per code and list size. Each trial took exactly the
sum of its costs plus its H, and the worst trial therefore takes 1,068 cycles
at L = 8.

Results
-------

The figures below were measured by ``make formal JOBS=2 FORMAL_JOBS=2`` on
the shared eight-core machine, at a load average of 4 to 7, before the six
tasks of the decoder dispatch and merge were added (their run is given under
Decoder dispatch and merge). The eighteen tasks took 353 seconds in all. Each
time in the table is the wall-clock time of that task. The occasion queue at depth 8 and the three tasks that prove
the sorter at eight paths in parts take 314 seconds of one core together. An
earlier run without the queue at depth 8, at a load average of about 9, took
264 seconds for the other seventeen tasks, with each of them within 15
seconds of the times below.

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
     - 6 s
     - pass, all seven properties
   * - occasion queue, depth 4
     - ``abc pdr``
     - unbounded
     - 10 s
     - pass, all seven properties
   * - occasion queue, depth 8
     - ``abc pdr``
     - unbounded
     - 201 s
     - pass, all seven properties
   * - sorter, two paths, L = 1 and 2
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 1 s
     - pass, all five properties
   * - sorter, four paths, L = 1 to 4
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 8 s
     - pass, all five properties
   * - sorter, eight paths, L = 2
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 3 s
     - pass, all five properties
   * - sorter, eight paths, L = 4
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 8 s
     - pass, all five properties
   * - sorter, eight paths, L = 1 to 8, rank facts assumed
     - ``smtbmc bitwuzla``
     - k-induction, k = 4
     - 87 s
     - pass, all five properties
   * - sorter rank order, eight paths
     - ``smtbmc bitwuzla``
     - k-induction, k = 3
     - 5 s
     - pass
   * - sorter rank count, eight paths
     - ``smtbmc bitwuzla``
     - k-induction, k = 3
     - 21 s
     - pass, both properties
   * - candidate dispositions
     - ``abc bmc3``
     - bounded, 16 cycles
     - 26 s
     - no counterexample, all seven properties
   * - candidate dispositions, cover
     - ``btor btormc``
     - 16 cycles
     - 32 s
     - all three covers reached within the bound
   * - decoder stop
     - ``smtbmc yices``
     - bounded, 24 cycles
     - 141 s
     - no counterexample, all three properties
   * - decoder stop, cover
     - ``smtbmc yices``
     - 24 cycles
     - 8 s
     - both covers reached, at cycles 4 and 5
   * - decoder schedule, N = 32 to 512
     - ``smtbmc yices``
     - k-induction, k = 3
     - 17 s
     - pass, all ten properties
   * - decoder schedule, cover
     - ``smtbmc yices``
     - 16 cycles
     - 11 s
     - cover reached at cycle 14
   * - decoder instruction cost, N = 32 to 512, L = 1 to 8
     - ``smtbmc yices``
     - k-induction, k = 3
     - 21 s
     - pass, all eight properties
   * - decoder instruction cost, cover
     - ``smtbmc yices``
     - 16 cycles
     - 43 s
     - both covers reached, at cycles 9 and 15

That run ended with 85 passed, 0 failed. ``make test-formal-sim`` passes on
seeds 1 to 3 with the rank facts asserted, and each harness checks well over
20 transactions.

Decoder dispatch and merge
--------------------------

The harness (``plw_dec_dispatch_formal``) surrounds ``plw_dec_dispatch`` with
a pool of four contexts that is filled in order at free times, each fill with
a free one-core flag, and with abstract cores. A core starts on the context
that it is handed, finishes at any later time and presents its outcome until
the dispatch takes it. The merged output is taken whenever a free input
allows. Two chosen trials, the first filled before the second, carry a mark
each, so the proof covers any pair of trials. A descriptor of the pool
changes only when its context is filled, so it holds from valid to release as
rate recovery holds it. The copy that the dispatch keeps of a bound context
is correct only under that rule. The tasks run at two cores
(``dispatch2``, ``merge2`` with a merge depth of 2 and ``merge2_deep`` with a
depth of 3) and at one core (``dispatch1``, ``merge1``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plw_formal_dispatch_issue_order``
     - a core is handed only the oldest full context that no core holds
   * - ``plw_formal_dispatch_one_start``
     - at most one core starts in a cycle
   * - ``plw_formal_dispatch_one_core``
     - a trial of an epoch with one core starts only in core 0
   * - ``plw_formal_dispatch_exclusive``
     - no two cores hold one context
   * - ``plw_formal_dispatch_release``
     - a context is released exactly when its core hands back the outcome
   * - ``plw_formal_dispatch_progress``
     - the oldest full context waits at most one cycle while an allowed
       core is free
   * - ``plw_formal_dispatch_context_copy``
     - the descriptor that a core is shown equals that of its context in
       the pool while the core holds it
   * - ``plw_formal_merge_once``
     - the first chosen trial leaves the merge once, after a core took it
   * - ``plw_formal_merge_order``
     - the second chosen trial leaves only after the first
   * - ``plw_formal_merge_progress``
     - the first chosen trial, once finished with no older trial in a core,
       reaches the output within one cycle of an empty output register
   * - ``plw_formal_merge_no_stall``
     - a core with a finished outcome is held only while its own buffer
       holds ``MERGE_DEPTH`` outcomes, apart from the first cycle after reset

Six lemmas (``plw_formal_lemma_pointers``, ``plw_formal_lemma_counts``,
``plw_formal_lemma_cores``, ``plw_formal_lemma_pool``,
``plw_formal_lemma_marks`` and ``plw_formal_lemma_waits``) tie the order FIFO,
the merge buffers and their counts to the trials that the harness follows, so
that the merge properties are inductive. The dispatch tasks are proved for
all time with ``abc pdr``. The merge tasks use k-induction with k = 3
(``smtbmc yices``). A cover task reaches, within 24 cycles, the second trial
handed over before the first, and both cores held by full buffers.
``make formal`` runs the six tasks in about 90 seconds with four jobs, most
of it ``merge2_deep``.

The unit carries concurrent assertions for the same rules
(``plw_dispatch_outcome_order``, ``plw_dispatch_context_exclusive``,
``plw_dispatch_core_release``, ``plw_dispatch_no_stall`` and
``plw_dispatch_core_copy`` among them),
which run in every top-level case and in ``make test-dec_dispatch``.

What the proofs leave out
-------------------------

The queue proof takes the rules of the register block as assumptions and does
not prove that ``plw_regs`` keeps them. The sorter proof covers the sorter
alone, not the use of its result in the decoder. At eight paths it is proved
in three parts, and one step of their composition, that ranks which differ and
lie below the candidate count take every value below it, is argued above and
not checked by a solver. The dispatch proof uses abstract cores and a pool of four contexts, and
holds at one and two cores with merge depths of 2 and 3 only. The disposition proof is bounded to 16 cycles. It
uses at most three candidates per occasion, two-bit window tags and abort
tags, and only the wake-up fields that change the issue order. A fault that
needs a longer run or more candidates is therefore not found. The proof does
not check the wake-up decision itself or the DCI items.

The stop bound of a decode (the outcome within 16 cycles of an abort or an
early stop) is proved only in a run bounded to 24 cycles from reset with
N = 32 and list sizes 1 and 2. The decode length is proved in two parts that
hold for all time, the schedule length and the cost of each instruction. Both
leave out the cycles in which the CRC check holds the decoder, and no proof
bounds those cycles. The composed bound is below the 1,250-cycle budget at
N = 32 and 64, with room for those cycles. At N = 512 it is not. For an
arbitrary frozen mask the composed bound is 6,838 cycles. The worst-trial
bound of 1,053 cycles plus the CRC hold cycles uses the schedule of the model
for that mask, which is not proved to be the schedule of the walker. The
1,250-cycle budget of the worst trial is therefore still only measured
(``make test-list_dec-codes``). Note also that N = 32 cannot carry a DCI,
whose K is at least 36, and that rate recovery never chooses N below 128.
