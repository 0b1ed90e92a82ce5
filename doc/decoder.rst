Plaster-WUS decoder algorithm
=============================

The decoder is a fast simplified successive-cancellation list (Fast-SSCL)
decoder with min-sum updates, aided by the DCI CRC. Its arithmetic, node
decomposition, list management and CRC handling are specified here in full,
to make the decoded bits, the path metric, the matched RNTI and the outcome of
each decode a function of the trial context alone. The reference model and
the RTL must agree bit for bit.

Inputs
------

A decode starts from the trial context, which consists of the following:

* N = 2^n (32 to 512)
* the channel LLRs λ_0 to λ_(N−1) in codeword order (8-bit, −127 to +127)
* the frozen mask and K
* the list size L (1, 2, 4 or 8)
* the RNTI set of the candidate
* the input interleaver pattern Π of TS 38.212 section 5.3.1.1 for this K

Decoded bit k in decode order (the k-th information position in increasing
index) is the interleaved bit c'_k = c_Π(k), where c is the payload followed
by the 24 CRC bits.

Arithmetic
----------

LLRs inside the decoder are 8-bit values from −127 to +127. The hard decision
HD(α) is 1 when α < 0 and 0 otherwise. For an internal node with LLRs α of
length 2m, the left child gets

   f(α_i, α_(i+m)) = s × min(abs(α_i), abs(α_(i+m))), i < m

with s = −1 when one of the two is negative and the other is not, and +1
otherwise. Once the left child has returned its partial sums β_l, the right
child gets

   g_i = clip(α_(i+m) + α_i) when β_l,i = 0, clip(α_(i+m) − α_i) when β_l,i = 1

where clip limits to −127 to +127. A node returns β = [β_l ⊕ β_r, β_r].

Path metrics are unsigned 12-bit values. Each metric update computes the new
value at full precision and then clips it to 0 to 4,095. The first path starts
with metric 0.

Node decomposition
------------------

The code tree is walked depth first, left before right, from the root of size
N. A node of size Nv covering frozen-mask bits v_0 to v_(Nv−1) is taken as the
first type in this table that applies:

.. list-table::
   :header-rows: 1

   * - Type
     - Condition
   * - Rate-0
     - all bits frozen, any size
   * - Rate-1
     - no bit frozen, Nv ≤ 16
   * - Repetition
     - all bits frozen except the last, 2 ≤ Nv ≤ 32
   * - SPC
     - only the first bit frozen, 4 ≤ Nv ≤ 16
   * - leaf
     - Nv = 1 (a frozen leaf is Rate-0, an information leaf is Rate-1)
   * - split
     - otherwise (compute f, decode the left child, compute g, decode the
       right child, combine)

Node processing
---------------

Each active path p holds LLRs α, a metric PM_p, partial sums, decoded bits, a
CRC state and a fail flag. At a node, each active path is processed with the α
of that path. Where the node splits the list, candidates are formed from all
active paths and selected (see List selection), and the survivors carry on
with the node from the state of their parent.

**Rate-0.** β = 0 and PM_p += Σ abs(α_i) over the i with α_i < 0. No bits are
decoded.

**Repetition.** Each path gives two candidates, bit b = 0 with metric
PM_p + Σ abs(α_i) over α_i < 0, and b = 1 with metric PM_p + Σ abs(α_i) over
α_i > 0. They are numbered 2p + b. After selection, β is all b, and the one
decoded bit (the last position) is b.

**Rate-1.** β_i = HD(α_i), and the metric is unchanged. The positions are
ordered by increasing abs(α_i), with equal values ordered by increasing i,
which gives q_0, q_1 and so on. Then one split is made for each t = 0 to
T − 1, with T = min(L − 1, Nv). In each split, candidate 2p keeps β with the
metric unchanged, and candidate 2p + 1 flips β at q_t and adds abs(α_(q_t)) to
the metric. Each split is a separate selection, and the survivors keep the
order q of their parent.

**SPC.** β_i = HD(α_i), and the positions are ordered as for Rate-1. When the
parity of β is odd, β at q_0 is flipped and PM_p += abs(α_(q_0)). Then one
split is made for each t = 1 to T − 1, with T = min(L, Nv). In each split,
candidate 2p keeps β, and candidate 2p + 1 flips β at q_t and at q_0. Its
metric is PM_p + abs(α_(q_t)) + abs(α_(q_0)) when β at q_0 currently equals
HD(α_(q_0)), and PM_p + abs(α_(q_t)) − abs(α_(q_0)) otherwise.

For Rate-1, SPC and repetition nodes, the decoded bits are u = β G_Nv, with
G_Nv the n-fold Kronecker power of [[1, 0], [1, 1]], taken at the information
positions of the node in increasing index. With L = 1, no Rate-1 or SPC split
takes place, and a repetition node keeps the better of its two candidates.

List selection
--------------

At a split with A active paths (list indices 0 to A − 1), there are 2A
candidates, numbered 2p + b. The min(L, 2A) candidates with the smallest
metrics survive, and equal metrics are ordered by the lower candidate number.
The survivors become the new list in that order. List index 0 therefore always
holds the smallest metric. The list starts with one active path and grows at
splits until it holds L.

CRC and early stop
------------------

Each path keeps a 24-bit syndrome S and a sticky fail flag F. At the start,
S = Σ_(t=A)^(A+23) r(t) and F = 0, where r(t) = x^(24+t) mod g(x) for the
CRC24C generator g, as a 24-bit vector whose bit j is the coefficient of
x^(23−j). When a path decodes bit k (in decode order) with value u, one of
two cases applies:

* If i = Π(k) < A, the bit is payload bit a_i, and S ⊕= u × r(A − 1 − i).
* Otherwise, the bit is CRC bit j = Π(k) − A, and S_j ⊕= u. The path then
  checks bit j when j < 8, or when all RNTIs of the candidate have the same
  bit 23 − j. In that check, F is set if S_j differs from the expected value,
  which is 0 for j < 8 and that common RNTI bit otherwise.

The bits of a node are decoded once its last split is done, and they are
applied to S and F one at a time in decode order.

Because the interleaver places each CRC bit after all payload bits that it
depends on, S_j is complete when bit j is checked. A survivor takes a copy of
S and F from its parent. A flagged path keeps its list slot and metric, and
selection ignores the flag. The list therefore evolves in the same way as it
would without the distributed check.

At the end, path p passes for RNTI entry r of the candidate when F_p = 0 and
S_p equals eight zeros followed by the 16-bit value of r (S_8 is the most
significant bit of the value). The outcome is one of these:

* ``HIT`` when a path passes. The winner is the passing path with the lowest
  list index, matched to the lowest passing RNTI entry, and the outcome
  carries its metric and its K decoded bits in decode order.
* ``EARLY_STOP`` when all paths of the final list are flagged.
* ``CRC_FAIL`` otherwise.

Once all active paths are flagged, they stay flagged, because each later path
descends from a flagged one. The decoder may therefore stop as soon as it sees
this, and the outcome is the same as if it had run to the end.

Decode order and schedule
-------------------------

The decoder walks the code tree in the order given above, and each step of
the walk is one instruction. An instruction is either an f or g step that
fills the LLRs of a child node, or a Rate-0, Rate-1, repetition or SPC node
(each leaf is one of these). Because the instruction sequence depends on the
frozen mask alone, a schedule walker derives it from the mask of the context
while the trial runs, one instruction ahead of the datapath. The node types
are not on the timing path of the datapath.

For the worst trial (A = 140, aggregation level 16, E = 1,728, N = 512), the
frozen set gives the following schedule. Aggregation level 8 gives the same
code, because the frozen set of a repetition code does not depend on E. The
counts come from the schedule function of the reference model, and the walker
issues this same schedule (see Legal codes below).

.. list-table:: Worst-trial schedule
   :header-rows: 1

   * - Item
     - Count
   * - split nodes (one f and one g step each)
     - 50
   * - Rate-0 nodes
     - 16
   * - Rate-1 nodes
     - 11
   * - repetition nodes
     - 12
   * - SPC nodes
     - 12
   * - selections at L = 1, 2, 4, 8
     - 12, 35, 77, 119

Each path processes 16 LLRs per cycle, and all active paths work on the same
node in lockstep. The instructions cost the following numbers of cycles.

.. list-table:: Instruction cost
   :header-rows: 1

   * - Instruction
     - Cycles
   * - dispatch
     - 1 per instruction
   * - f or g step below the root, node of size Nv
     - max(1, Nv / 32)
   * - f or g step at the root, which reads the channel rows one at a time
     - N / 16 + 1
   * - node analysis (read, sums and ranking, load)
     - max(1, Nv / 16) + 3
   * - selection
     - 3 per selection
   * - node end (partial sums, decoded bits)
     - one per 16-bit partial-sum row of the ancestor that the node returns
       to, 2^(t − 4) at an ancestor of stage t above 4, otherwise 1

With these costs, the worst trial needs 151 dispatches, 230 step cycles, 262
node cycles, the extra node-end cycles of the returns to stages 5 to 8, and
three cycles per selection. A decode also takes two cycles for the trial
start and the first instruction of the walker, and three for the end
instruction. It also waits in each cycle in which the CRC check holds it,
that is, for an event that the CRC queue does not accept or for the final
result after the finish event. The sum of the costs over a schedule, with the
start and the end, is the model bound of the code at that list size.

Legal codes
~~~~~~~~~~~

The decoder only ever sees a finite set of codes. A payload size A from 12
to 140 at aggregation level 1, 2, 4, 8 or 16 is a legal code when K = A + 24
does not exceed E = 108 × AL, and rate recovery then fixes N, the
rate-matching mode and the frozen set. There are 589 legal codes, 73 at
aggregation level 1 (A up to 84) and 129 at each other level. They use N =
128 (73 codes, puncturing and shortening), 256 (129 codes, puncturing and
shortening) and 512 (387 codes, puncturing and repetition), and none uses N
= 32 or 64. They have 391 distinct frozen sets, because a repetition code at
N = 512 has the same frozen set at aggregation levels 8 and 16.

You run ``make test-list_dec-codes`` to decode each legal code at each list
size, 2,356 trials in all. Each trial uses a codeword that the model encodes
from a random payload and passes through light noise (standard deviation 0.2
of the signal, which is 16 LLR steps). Where the model would stop early, the
codeword is sent noise-free instead, so that each trial runs to its end. For
each trial, the target checks:

* the outcome against the model
* the final list against the model, as under Verification
* the instruction stream of the walker against the schedule of the model,
  instruction by instruction
* the length from context hand-over to outcome against the model bound plus
  the CRC holds
* the length against the 1,250-cycle budget

A walker instruction carries its kind and stage. A node also carries its first
decoded bit, whether it is the last node, and the stage that it returns to
(except for the last node). ``make test-list_dec`` applies the walker and
bound checks to those of its trials that run to their end, and it compares
the instructions of a trial that stops early with the start of the schedule
of the model.

In each trial, the length was equal to the model bound plus the CRC holds.
The worst code at each list size is A = 140 at aggregation level 8 or 16.
The walker check was shown to fail on a copy of the walker that no longer
takes a four-position SPC node. On that copy, 2,312 of the 2,356 trials
reported the first instruction that differs.

.. list-table:: Legal codes, context hand-over to outcome (``make test-list_dec-codes``)
   :header-rows: 1

   * - L
     - Largest model bound
     - Longest trial
     - CRC holds in it
     - Most CRC holds, any code
     - Budget
   * - 1
     - 732
     - 760
     - 28
     - 28
     - 1,250
   * - 2
     - 801
     - 825
     - 24
     - 24
     - 1,250
   * - 4
     - 927
     - 944
     - 17
     - 17
     - 1,250
   * - 8
     - 1,053
     - 1,068
     - 15
     - 15
     - 1,250

These figures use the four-entry CRC queue of the product. ``make
test-list_dec`` also runs a two-entry queue. With that queue (``make
test-list_dec-codes LIST_DEC_CODE_DEPTHS=2``), the longest trials take 760,
825, 947 and 1,073 cycles at L = 1, 2, 4 and 8, with at most 28, 24, 20 and
20 CRC holds.

The CRC holds are measured, not proved. Each code runs once per list size
with one payload and one RNTI. A run with ``SEED=2``, which draws other
payloads and noise, gave the same figures. The trials of ``make
test-list_dec`` show the same holds for a clean and a noisy trial of one
code, with one and four RNTIs, wherever both run to their end. Because an
early stop or an abort ends a trial sooner, neither is part of these figures.

Microarchitecture
-----------------

A decoder core (``plw_dec_core``) holds the three units that decode one
trial. The list decoder (``plw_list_dec``) walks the schedule and holds the
path state. The path-metric sorter (``plw_pm_sort``) selects the survivors of
each split. The CRC check (``plw_crc_check``) follows the list with a
separate set of syndromes and decides the outcome. Because selection does not
depend on the CRC, the CRC check runs behind the decoder through an event
queue, and the outcome waits for it.

The top level holds ``DEC_CORES`` cores (1 or 2, 2 by default), each on a
gated clock of its own. Rate recovery fills a pool of four trial contexts in
issue order. The dispatch unit (``plw_dec_dispatch``) hands the oldest full
context to a free core and passes the outcomes of the cores on to the skip
controller in issue order. The skip controller, the DCI extractor and the
report writer therefore see one outcome stream, as they would with a single
core. Rate recovery and the dispatch run on ``clk_i``.

::

   rate recovery        plw_dec_dispatch
   4 trial contexts --> oldest full context --> core 0 --> merge buffer 0 --+
   filled in issue      to the first free   --> core 1 --> merge buffer 1 --+--> skip controller
   order                core, core index    --> order FIFO -----------------+    in issue order

The sections on LLR memory, path state, selection and the CRC check describe
one core. Both cores are the same, and neither depends on the state of the
other.

.. list-table:: Decoder files
   :header-rows: 1

   * - Module
     - Contents
   * - ``plw_dec_pkg``
     - instruction, event and CRC result types shared by the decoder units
   * - ``plw_dec_dispatch``
     - context hand-over to the cores, order FIFO, merge buffers, outcome
       register
   * - ``plw_dec_core``
     - one decoder core, the list decoder, sorter and CRC check wired
       together
   * - ``plw_list_dec``
     - trial start and context release, instruction execution, abort,
       outcome
   * - ``plw_list_dec_sched``
     - schedule walker and node classification
   * - ``plw_list_dec_bank``
     - LLR storage of one path bank, lower and upper halves of each stage
   * - ``plw_list_dec_fg``
     - 16 f or g lanes of one path
   * - ``plw_list_dec_leaf``
     - node analysis of one path: penalty sums, hard decisions, ranking of the
       eight least reliable positions
   * - ``plw_list_dec_psum``
     - partial-sum storage of one path slot
   * - ``plw_list_dec_paths``
     - metrics, bank and partial-sum pointers, node return, decoded bits and
       node state of each path, candidate metrics, survivor copy
   * - ``plw_pm_sort``
     - two-stage sorter
   * - ``plw_crc_check``
     - interleaver table, event queue, syndromes, fail flags, final check
   * - ``plw_crc_rom``
     - CRC24C remainder and start syndrome tables, generated by
       ``rtl/gen/plw_crc_rom.py``

Cores and dispatch
~~~~~~~~~~~~~~~~~~

**Context pool.** Rate recovery keeps its two accumulator banks and finishes
them in turn into four trial contexts, one context at a time and in issue
order (context 0, 1, 2, 3 and then 0 again). A context holds the channel LLRs
in a RAM of its own, the interleaver pattern, the frozen mask and the trial
descriptor. Each core has one LLR read port and one interleaver read port,
and each port carries the index of the context that the core holds. The RAM
of a context takes the read of the core whose index names it. Because the
dispatch never binds one context to two cores, two reads never meet on one
RAM. The read data arrives one cycle after the read, as it did with a single
context port.

**Dispatch.** The dispatch keeps a pointer to the oldest context in issue
order. When that context is full and not yet bound, it goes to the free core
with the lowest index, so core 0 takes it when both cores are free. A trial
of an epoch with ``GLOBAL.CORES`` = 1 (``one_core`` in the trial descriptor)
waits for core 0, and the trials behind it wait as well, because contexts are
handed over only in issue order. The binding is registered, and the core sees
its context as valid from the next cycle. On the same edge the dispatch copies
the descriptor of the context into a register of that core and drives
``core_ctx_info_o`` from the copy, so the logic of the core that reads the
descriptor starts at a flop instead of behind the context multiplexer. The
copy is loaded only at binding, because rate recovery holds a context
unchanged from valid to release. Like the descriptors in rate recovery, the
copy has no reset, because the core acts on it only while
``core_ctx_valid_o`` is high. In the same cycle, the dispatch
pushes the index of the core into the order FIFO. A core becomes free in the
cycle in which its outcome enters its merge buffer. Its release pulse is then
passed to the context that it held, and rate recovery may fill that context
again.

**Merge.** Each core has a merge buffer of ``MERGE_DEPTH`` finished outcomes,
each with its decoded bits. The outcome handshake of a core is ready whenever
its own buffer has room, so a core stalls only on its own full buffer. The
head of the order FIFO names the core whose buffer holds the next outcome in
issue order. When that buffer has an outcome and the output register is empty
or being read, the outcome moves into the output register, which drives the
skip controller. A short trial on core 1 that finishes before a long one on
core 0 therefore waits in its buffer until the long one has left. The order
FIFO has one entry for each trial that a core and its buffer can hold, so it
never fills.

**Back pressure.** A full ring or a held power decision stops the skip
controller from taking outcomes. The output register then holds its outcome,
the merge buffers fill, each core keeps its outcome and its context, and rate
recovery stops when no context is free. No outcome is dropped. The skip
controller lets up to 16 trials be in flight between issue and outcome, which
covers the fetch, the descrambler, both accumulator banks, the four contexts,
the merge buffers of both cores and the output register.

.. list-table:: Units of the decoder cores and their sizes
   :header-rows: 1

   * - Unit
     - Item
     - Size
   * - ``plw_dec_core``
     - copies
     - ``DEC_CORES``, 1 or 2 (2 by default), each on its own gated clock
   * - ``plw_dec_core``
     - paths
     - ``LIST_MAX``, 1, 2, 4 or 8 (8 by default)
   * - ``plw_dec_core``
     - CRC event queue
     - ``CRC_QUEUE_DEPTH`` = 4 events
   * - ``plw_dec_dispatch``
     - merge buffer
     - ``MERGE_DEPTH`` = 2 outcomes per core, at least 2
   * - ``plw_dec_dispatch``
     - order FIFO
     - ``DEC_CORES`` × (``MERGE_DEPTH`` + 1) core indices, 6 with two cores
   * - ``plw_dec_dispatch``
     - output register
     - 1 outcome
   * - ``plw_rate_recover``
     - trial contexts
     - ``NUM_CONTEXTS`` = 4 (``plw_pkg``)
   * - ``plw_rate_recover``
     - channel LLRs
     - one ``plw_ram_1r1w`` of 32 rows of 128 bits per context
   * - ``plw_rate_recover``
     - interleaver patterns
     - 164 entries of 8 bits per context in flops, ``DEC_CORES`` read ports
   * - ``plw_rate_recover``
     - frozen masks
     - 512 bits per context in flops
   * - ``plw_rate_recover``
     - accumulator banks
     - 2
   * - ``plw_report_wr``
     - decoder clock enables
     - one per core, each with an 8-bit hold-off counter
   * - ``plw_clock_gate``
     - clock gates
     - one per core
   * - ``plw_skip_ctrl``
     - trials between issue and outcome
     - 16

.. list-table:: ``plw_dec_dispatch`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ctx_valid_i[4]``, ``ctx_info_i[4]``
     - in
     - full contexts of the pool and their descriptors
   * - ``ctx_release_o[4]``
     - out
     - release of a context, when the core that holds it hands over its
       outcome
   * - ``core_ctx_valid_o[C]``, ``core_ctx_info_o[C]``, ``core_ctx_idx_o[C]``
     - out
     - context bound to each core, its descriptor, and its index, which
       selects the context for the read ports of the core
   * - ``core_ctx_release_i[C]``
     - in
     - release pulse of each core
   * - ``core_outcome_valid_i[C]``, ``core_outcome_i[C]``,
       ``core_outcome_ready_o[C]``
     - in, in, out
     - outcome of each core, taken while its merge buffer has room
   * - ``outcome_valid_o``, ``outcome_o``, ``outcome_ready_i``
     - out, out, in
     - outcomes in issue order, to the skip controller

C is ``DEC_CORES``. A core has the context and outcome ports of the list
decoder (``ctx_*``, ``aborted_i``, ``outcome_*`` and ``busy_o``), and the
sorter and CRC check are wired inside it.

Elaboration stops when ``DEC_CORES`` is not 1 or 2, or when ``MERGE_DEPTH``
is below 2. The assertions at the end of ``plw_dec_dispatch`` number the
trials in dispatch order and check that the outcomes leave in that order.
They also check that the order FIFO counts exactly the trials that the cores
and their buffers hold, that no context is bound to two cores, that a
core keeps its context until it releases it, and that the copy of a busy
core equals the descriptor of its context in the pool
(``plw_dispatch_core_copy``). That a one-core trial never goes
to core 1 is proved by ``make formal`` and checked by ``make
test-dec_dispatch``.

LLR memory
~~~~~~~~~~

Each of the eight path banks holds stages 0 to 8 of the code tree, 511 LLRs
(4,088 bits) in flops. The channel LLRs of stage 9 stay in the trial context
and are read through the context port of the core. A path reads stage s + 1
from the bank that its pointer for that stage names, writes stage s into the
bank that belongs to the path, and sets its pointer to itself. On a split, a
survivor copies the pointers of its parent, and no LLRs are copied. Because
all paths write the same stage in the same cycle, no bank is overwritten while
another path still needs its contents.

Each stage above 4 is held as two arrays, one for the lower and one for the
upper half of its rows. An f or g step at output row r needs row r of both
halves of its parent. Each array therefore has one read port and one write
port, and each bank is read at one stage and row index per cycle. A node
analysis reads the rows of the stage of the node in order, and takes each row
from the half that holds it.

The root step reads channel rows through the context port, which has one
cycle of latency. It reads row r and then row r + N / 32, and writes output
row r, which takes two cycles per output row.

Path state
~~~~~~~~~~

For each path, the decoder holds the 12-bit metric, nine bank pointers, nine
partial-sum pointers, the K decoded bits, and the state of the current node
(hard decisions, current beta, the eight least reliable positions with their
magnitudes, and the two penalty sums). A selection copies the metric, the
pointers, the decoded bits and the node state from the parent to each
survivor in one cycle.

The partial sums of the pending left children (2^s bits at stage s, 511
bits per path) are held in eight slots of 16-bit rows, which are shared
through the partial-sum pointers in the same way as the LLR banks. When a
node ends, its beta is combined with the left partial sums of each ancestor up
to the first one that is a left child (stage t). The result is written, one
16-bit row per cycle, to the row of that ancestor in the slot that belongs to
the path. Row r of the result reads row r of each stage in between (wrapped to
the rows of that stage) through the pointers. The return therefore takes
2^(t − 4) cycles for t above 4, and one cycle otherwise. The decoded bits of
the node, u = beta G, are written to rows of 16 bits at the first bit index
of the node, through a 16-bit shift into two adjacent rows.

Selection
~~~~~~~~~

The candidate metrics of a split are computed from the path state and
presented to the sorter. The sorter compares each pair of candidates in its
first stage. In its second stage, it counts for each candidate the candidates
ranked ahead of it, and picks the candidate of each rank below min(L, 2A).
Equal metrics rank by the lower candidate index. The decoder copies the state
of the survivors in the cycle after the sorter output. One selection
therefore takes three cycles, which is within the split-loop budget.

.. list-table:: ``plw_pm_sort`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``valid_i``
     - in
     - candidates presented
   * - ``cand_valid_i[2L]``, ``metric_i[2L]``
     - in
     - candidate 2p + b present, and its metric
   * - ``keep_i``
     - in
     - number of survivors, min(L, 2A)
   * - ``valid_o``
     - out
     - result ready, two cycles after ``valid_i``
   * - ``survivor_valid_o[L]``, ``survivor_o[L]``, ``metric_o[L]``
     - out
     - survivor of each rank, its candidate index and metric, held until the
       next result

CRC check
~~~~~~~~~

At the start of a trial, the CRC check loads the interleaver pattern through
the context port, one entry per cycle. For each decode index, it stores
either the payload remainder index A − 1 − Π(k) or the parity bit index
Π(k) − A. It also decides, for each parity bit, whether all RNTIs of the
candidate agree on it. The decoder sends three kinds of events in decode
order: a permutation after each selection, the decoded bits of each node
that has information bits, and a finish event after the last node. The check
applies one permutation or one decoded bit per cycle to all paths, and the
syndromes and fail flags thereby follow the list in the same way as in the
algorithm. A bit waits if its interleaver entry has not arrived yet.

The event queue holds four events. When it is full, the decoder holds back its
next selection or node end, and no event is lost. When all active paths are
flagged, the check raises its early-stop flag, and the decoder ends the trial
with ``EARLY_STOP``. On the finish event, the check compares each unflagged
path with each RNTI of the candidate and returns the lowest passing list
index with its lowest passing RNTI entry.

.. list-table:: ``plw_crc_check`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_i``, ``clear_i``
     - in
     - begin a trial, or drop it after an abort or early stop
   * - ``payload_size_i``, ``k_i``, ``rnti_mask_i``, ``rnti_value_i``
     - in
     - trial parameters, sampled with ``start_i``
   * - ``pi_rd_en_o``, ``pi_rd_addr_o``, ``pi_rd_data_i``
     - out, out, in
     - interleaver read, passed through the decoder to the context port
   * - ``event_valid_i``, ``event_i``, ``event_ready_o``
     - in, in, out
     - event queue
   * - ``early_stop_o``
     - out
     - all active paths are flagged
   * - ``result_valid_o``, ``result_o``
     - out
     - result of the finish event, held until the next start or clear

Context, abort and outcome
~~~~~~~~~~~~~~~~~~~~~~~~~~

A core sees only the context that the dispatch has bound to it. It starts a
trial in the first cycle in which that context is valid and no outcome of the
core is waiting, and it releases the context with a one-cycle pulse on
``ctx_release_o`` in the cycle in which the merge takes its outcome. The
context must stay valid and unchanged until then. ``busy_o`` is high from
the start of a trial until its outcome is accepted.

Aborts act on commands, not on tags, because two commands in the block can
share a tag. Each trial carries the skip-controller bank of its command
(``occ_bank`` of the trial descriptor). The skip controller holds
``aborted_i`` high for a bank from the cycle after the abort until the bank is
freed, and the same marks reach every core. The summary of an aborted command
can be made before its trials have returned, and the bank is then freed once
the last of them has left the merge. A trial of an aborted command ends in
one of these ways, depending on where the mark finds it:

* A trial that has not started yet, in a context or still on its way to one,
  ends at once with ``ABORTED`` when a core starts it.
* A running trial ends in the next cycle with ``ABORTED``.
* A finished trial in a merge buffer or the output register keeps its
  outcome.

In each case the outcome leaves the merge in its place in issue order. The
skip controller takes every outcome of a marked bank at once, even while the
record path is busy, and writes no record for it. A trial of the other bank
runs to its end, whatever its tag. Because a bank is freed only after every
trial of its command has returned, a bank that is used again starts unmarked.
Outcomes other than ``HIT`` carry zero metric, RNTI index and bits.

Clock gating
~~~~~~~~~~~~

Each core has a clock gate (``plw_clock_gate``) of its own, and the report
writer drives one enable per core. A core needs its clock while the dispatch
has bound a context to it, while it decodes or holds an outcome that the
merge has not taken (``busy_o``), and in each cycle in which an abort takes
effect. Each enable has its own hold-off counter, which is loaded with
``CLK_CTRL.HOLDOFF`` in each cycle of need and counts down afterwards. The
enable is high while the core needs its clock, while its counter is not zero,
or while ``CLK_CTRL.FORCE_CLOCK`` is set. The gate is also open while the
internal reset is asserted and while ``test_enable_i`` is high.

A core that is never handed a context, such as core 1 in an epoch with
``GLOBAL.CORES`` = 1, is clocked only in the cycles of an abort and their
hold-off. The dispatch, the merge buffers and the context pool stay on
``clk_i``, so an outcome that a core has handed over can leave the merge
while the gate of that core is closed. ``make synth`` accepts one gate latch
per core and no other latch. The rules as seen at the ports are given in the
*Plaster-WUS interface specification* (Decoder clock).

Timing
~~~~~~

The decoder units are synthesized and timed alone by the unit step of ``make
synth`` at the slow corner against the 368.64 MHz clock, before placement. The
step takes the core (``plw_dec_core``, with the list decoder inside) and the
dispatch (``plw_dec_dispatch``) as units, beside the sorter and the CRC check.
Their rows are in the *Plaster-WUS synthesis* document (Units). In the run of
revision ``c52b2ce`` the f or g step in ``plw_dec_core`` has 373.7 ps of slack,
from ``state_q`` to an LLR bank row. The figures that follow come from the run
on revision ``ccc408f``, at the 2,713 ps that the constraints then gave, in
which ``plw_list_dec`` was a unit of its own. In that run the f or g step of
``plw_list_dec`` has 422.9 ps of slack, from ``state_q`` to an LLR bank row,
and the path from ``sort_survivor_valid_i`` to ``crc_event_o`` has 161.7 ps
with the port budgets.

The f or g step is the longest register-to-register path of the decoder. It
runs from the bank read selects, which are registered when the instruction
is dispatched, through the row and stage multiplexers of each bank, the bank
select of the path and the f or g lanes with clipping, to the row write of
the bank that belongs to the path. The stage, row mask and bank of each path
are registered at dispatch, because the first synthesis, which decoded them
from the instruction in the same cycle, missed the clock by 86.6 ps on this
path. No pointer that they read can change between dispatch and use, and an
assertion checks this in simulation.

The worst path with port budgets runs from the survivor valids of the sorter
to the permutation event for the CRC check, whose path count is taken from
those valids in the same cycle. It gets only 20 % of the cycle because it runs
from a unit input to a unit output, and both ends are registers of other units
at the top level.

Storage
~~~~~~~

Each path bank (4,088 bits) and each partial-sum slot (511 bits) stays in
flops, and both are below the 4,096-bit size at which an array must sit behind
a RAM wrapper. Each core holds its own banks and slots, so a build with two
cores holds two copies of everything in this section. In an earlier unit
synthesis of ``plw_list_dec`` by
``make synth`` (417,171 cells), the 32,704 LLR flops took 11,921 µm² of the
52,443 µm² total, and the generic
gates of the banks are 25 % of the 290,897 of the unit before mapping. The
same LLRs would fit in about 46 ``fakeregfile_32x46`` macros of 102 µm² each
(the lower and upper halves of eight paths at 1,024 bits per row), which is
about 4,700 µm² by the macro outline. This macro version was not synthesized.

The flops are kept for three reasons. First, the f or g step meets the clock
with 422.9 ps to spare (``make synth``). Second, a register file returns its read data one
cycle late, and each f or g step below the root would take one cycle more.
That is about 100 cycles on the worst trial, and about 1,170 of the 1,250
cycles at L = 8. Third, the macros would add 46 blocks to place next to
logic that reads all of them in each step. If you move the banks behind
``plw_ram_1r1w``, you need only the one-cycle read pipeline, with no change to
the access pattern, because each stage above 4 is already split into a lower
and an upper array with one read and one write port each.

Synthesis size
~~~~~~~~~~~~~~

Before the partial sums were stored by row, the flat decoder came to 356,054
generic gates, and ABC did not finish within 30 minutes. With the hierarchy
kept through mapping, the generic gate count per submodule is as follows
(from ``generic_stat.txt`` of the unit step).

.. list-table:: Generic gates of ``plw_list_dec`` per submodule
   :header-rows: 1

   * - Submodule
     - Copies
     - Before
     - After
   * - ``plw_list_dec`` (bank selects, f or g inputs, control)
     - 1
     - 35,231
     - 28,898
   * - ``plw_list_dec_bank``
     - 8
     - 13,188
     - 9,206
   * - ``plw_list_dec_fg``
     - 8
     - 4,288
     - 4,288
   * - ``plw_list_dec_leaf``
     - 8
     - 11,066
     - 10,530
   * - ``plw_list_dec_paths``
     - 1
     - 87,763
     - 56,796
   * - ``plw_list_dec_psum``
     - 8
     -
     - 1,035
   * - ``plw_list_dec_sched``
     - 1
     - 4,724
     - 4,731
   * - total
     -
     - 356,054
     - 290,897

Most of the saving is in the partial sums. A survivor used to copy all 511
bits of the partial sums of its parent, and each node end evaluated the return
network of all stages at once. Now a survivor copies nine 3-bit pointers, and
a node end writes one 16-bit row per cycle. Splitting each bank into two
single-port halves removed the second read multiplexer of each bank. The
unit synthesizes in 16 minutes, most of them in ABC.

Verification
~~~~~~~~~~~~

You run ``make test-list_dec`` to test one decoder core (``plw_dec_core``,
with the decoder, sorter and CRC check inside) on trials that the reference
model encodes, passes through AWGN, quantizes and rate-recovers. The expected
outcome comes from the decoder of the model. The testbench plays the rate
recovery and dispatch side with two contexts, which it hands to the core
oldest first, and it stalls the outcome at random. For each trial, it compares the result, RNTI
index, metric and decoded bits. For each trial that runs to the end, it also
compares the number of selections, and the final list with the metric and the
K decoded bits of every path in list order. A tie that the sorter or the node
ranking breaks the other way therefore shows even where the winner stays the
same. The instructions of the walker and the decode length are checked as
described under Legal codes. The trials cover:

* each list size
* N = 64 (built directly, because no DCI size reaches it through rate
  matching), and N = 128 to 512 in all three rate-matching modes
* noise-only trials
* several RNTIs per candidate
* an RNTI set that misses the sent RNTI
* two paths that pass the CRC for different RNTIs
* random trials with coarse and saturating LLR scales
* LLRs of very few magnitudes (all zero, a codeword at one LLR step, and a
  full-scale codeword with an eighth of its positions erased), where nearly
  every rank and metric compare is a tie
* a hit at L = 2, 4 and 8 whose final list holds a path with its metric
  clipped at 4,095
* four codewords at each list size on frozen masks of their own, outside the
  legal codes, built from random blocks of sizes 1 to 32 in each special node
  pattern
* an abort in the middle of a trial, followed by a trial of the same command,
  which ends at once
* a trial of the other bank with the same tag, which decodes in full also
  when the first bank is marked during it
* a trial of the first bank after its mark is cleared
* a noise-only trial that ends in early stop (A = 140 at AL16 with L = 8, and
  A = 40 at AL2 with L = 1), run a second time with its bank marked from the
  cycle in which the early stop of the first run rose, which must end as
  ``ABORTED``
* a reset in the middle of a trial
* the worst trial at each list size

The final-list check was shown to fail on two copies of the design, one with
a sorter and one with a node ranking that breaks ties toward the higher
index. On each copy, 61 trials at the four-entry queue reported a final list
that differs from the model, where the outcome check alone caught one trial.

The testbench times the early stop of the unmarked run from the cycle in which
the trial starts, and it places the mark of the second run by that count. It
also checks that the decoder sees the mark and the early stop in the same
cycle, so a change in timing fails the test instead of moving the mark away
from the early stop. On a copy of the design in which the early stop takes
priority over the mark, both marked trials end as ``EARLY_STOP`` and fail.

N = 32 cannot carry the smallest K of 36 and is not tested. The same trials
run a second time with a two-entry CRC queue to make the decoder wait on a
full queue, because the four-entry queue does not fill in any of these
trials. A third build has ``LIST_MAX`` = 1, the smallest core that
``plw_top`` takes, and runs the list size 1 part of these trials, with six
random trials, from vectors of its own. ``make test-list_dec-codes`` then
decodes each legal code at each list size with the four-entry queue. Both
targets are part of ``make test``.
