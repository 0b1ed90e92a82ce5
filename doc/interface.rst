Plaster-WUS interface specification
===================================

Plaster-WUS searches one PDCCH monitoring occasion at a time for the downlink
control information (DCI) addressed to the handset. You configure CORESETs,
search space sets, DCI size classes and RNTIs over APB, commit the
configuration, and push one command per occasion. For each command, the block
enumerates the candidates of the monitored search space sets, reads their
soft bits from the LLR buffer of the demodulator, descrambles and
rate-recovers them, and decodes them with a CRC-aided list decoder. It writes
a 64-byte record for each DCI found, and one summary record per command, into
a ring in system memory. In wake-up mode, it also searches the format 2_6
candidates in a learned order and tells the power controller whether to wake
up.

Everything that this document specifies can be observed at the ports and
registers. The decoding algorithm, which fixes the decoded bits and metrics
bit for bit, is given in the document *Plaster-WUS decoder algorithm*.

Ports
-----

The top level is ``plw_top``. The request and response structs of each
interface are type parameters, with their defaults in ``plw_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - 368.64 MHz clock
   * - ``rst_ni``
     - in
     - logic
     - active-low reset, asynchronous assertion, release synchronized inside
   * - ``test_enable_i``
     - in
     - logic
     - forces the clock gates of the decoder cores open and does nothing
       else. The reset synchronizer has no test-mode bypass, and the flow
       inserts no scan. You tie it low in operation.
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``plw_apb_req_t``, ``plw_apb_rsp_t``
     - APB4 slave, 12-bit address, 32-bit data, ``PSTRB`` honoured
   * - ``llr_req_o``, ``llr_rsp_i``
     - out, in
     - ``plw_llr_req_t``, ``plw_llr_rsp_t``
     - LLR buffer read port with ``en``, ``addr`` (10 bits) and ``data``
       (128 bits)
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - ``plw_axi_req_t``, ``plw_axi_rsp_t``
     - AXI4 write master, AW, W and B channels, 64-bit data
   * - ``pwr_req_o``, ``pwr_rsp_i``
     - out, in
     - ``plw_pwr_req_t``, ``plw_pwr_rsp_t``
     - power controller sideband
   * - ``irq_o``
     - out
     - logic
     - level interrupt, asserted while ``INT_STATUS & INT_ENABLE`` is
       non-zero

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``LLR_ADDR_WIDTH``
     - 10
     - LLR buffer beat address width, which must match the port struct
   * - ``LLR_READ_LATENCY``
     - 2
     - cycles from a read enable to its data, at least 1. Any other value
       stops a simulation at its start, but elaboration has no check of it.
   * - ``AXI_ADDR_WIDTH``
     - 32
     - AXI address width, which must match the port struct
   * - ``AXI_ID_WIDTH``, ``AXI_ID``
     - 4, 0
     - width and value of the single AXI ID that the block uses
   * - ``AXI_MAX_OUTSTANDING``
     - 4
     - bursts in flight without a write response, a power of two of at
       least 2. Any other value stops a simulation at its start, but
       elaboration has no check of it.
   * - ``OCC_QUEUE_DEPTH``
     - 8
     - entries of the occasion queue (commands and commit markers), 2 to 15
       so that the level fits ``QUEUE_STATUS.LEVEL``. Any other value stops
       the elaboration of ``plw_top``.
   * - ``MAX_CANDIDATES``
     - 64
     - decodes per occasion after duplicate merging. The value is fixed, and
       any other stops the elaboration of ``plw_top``.
   * - ``LIST_MAX``
     - 8
     - largest list size, 1, 2, 4 or 8. The list decoder, the path-metric
       sorter and the CRC check of each decoder core hold this many paths, and
       a commit of a larger ``GLOBAL.LIST_SIZE`` is refused with code 1. Any
       other value stops the elaboration of ``plw_top``.
   * - ``DEC_CORES``
     - 2
     - decoder cores, 1 or 2. A commit of a larger ``GLOBAL.CORES`` is
       refused with code 22. Any other value stops the elaboration of
       ``plw_top``.

Reset
-----

All registers, queues, tables, history entries and pointers return to their
reset values when ``rst_ni`` is asserted, and the whole block is one reset
domain. The internal reset is released two rising clock edges after
``rst_ni`` rises. While the internal reset is asserted, ``PREADY`` and
``PSLVERR`` are low, and no APB transfer is accepted. ``llr_req_o.en``,
``axi_req_o.aw_valid``, ``axi_req_o.w_valid``, ``axi_req_o.b_ready``,
``pwr_req_o.valid`` and ``irq_o`` are also low, and no transfer is issued or
accepted on the other ports. You may start an APB access in the first cycle
after the internal reset ends, and it is served normally. If the setup phase
of an access falls in reset, the access is decoded in the first cycle after
the reset ends, and ``PREADY`` rises in the cycle after that.

A reset in the middle of a decode discards all commands, candidates, records
and decisions in the block. AXI bursts that were in flight are abandoned, and
the testbench memory may therefore hold a partly written slot. ``RING_WR_PTR``
is zero after reset, and your software must treat the ring as empty. You must
hold the LLR buffer and the power controller in reset with the block, or drop
the transactions that were in flight. You must also hold the AXI slave in
reset with the block, because AXI4 resets both ends of an interface together.

APB access
----------

Each access completes with ``PREADY`` high after zero or more wait states. A
write to ``CTRL`` with ``COMMIT`` set may take up to 16 wait states while the
configuration is checked, and all other accesses take none.

``PSLVERR`` is returned, and nothing changes, when you access an unmapped
address, write a read-only register, or write ``RING_BASE`` or ``RING_SIZE``
while the report writer is not idle. ``PSLVERR`` is also returned for a push
to a full queue, a commit into a full queue and a commit while another is
pending, and these three have the side effects described below. ``PSTRB``
selects the bytes written, and a byte whose strobe is low keeps its value.
Reserved bits read as zero and ignore writes. ``PPROT`` is ignored.

The block decodes each transfer in its setup phase, and whether the report
writer is idle is judged in that cycle. A read returns the value of the
register in the setup phase. A record that reaches the writer
during the access phase of an accepted ``RING_BASE`` or ``RING_SIZE`` write
waits until the write is done.

Configuration and commit
------------------------

The configuration registers (address ``0x100`` and above) are shadow
registers. Your writes change only the shadow copy, and reads return it. When
you write ``CTRL`` with ``COMMIT`` set, the shadow configuration is checked.
When the check passes, the shadow is copied into a pending bank,
``STATUS.COMMIT_PENDING`` is set, and a commit marker is placed in the
occasion queue behind the commands already pushed. When the marker leaves the
queue, the pending bank becomes the active configuration, the epoch count
(``STATUS.EPOCH``) advances by one, and ``COMMIT_PENDING`` clears. A command
is searched with the configuration that is active at the time it leaves the
queue. All commands pushed before a commit therefore use the old
configuration, all commands pushed after it use the new one, and shadow
writes made after the commit do not reach the committed set.

A commit is refused in the following cases, which leave the queue and the
configuration in force unchanged.

.. list-table::
   :header-rows: 1

   * - Case
     - ``PSLVERR``
     - ``CFG_ERROR.CODE``
     - Interrupt
   * - another commit is pending
     - yes
     - ``PENDING`` (15)
     - ``CFG_ERROR``
   * - queue full
     - yes
     - unchanged
     - ``QUEUE_OVERFLOW``
   * - check fails
     - no
     - code of the first failing check
     - ``CFG_ERROR``

The three cases are tested in the order of the table. A commit while another
is pending therefore returns code 15 even if its shadow would also fail a
check, and a commit refused because another is pending or the queue is full
answers without wait states. The other bits of
the same ``CTRL`` write still take effect.

A commit that passes clears ``CFG_ERROR`` to zero. The checks run in the order
of the table below, each over its entries in increasing index. The first check
that fails is reported, with the index of the failing entry in
``CFG_ERROR.INDEX``. That index is:

* the CORESET for codes 2 to 7
* the search space set for codes 8, 9, 11, 18, 19, 20 and 23
* the size class for codes 10, 13, 14 and 21
* the second flagged RNTI entry for code 12
* the scheduled-cell entry for code 16, and the later of the two entries for
  code 17
* 0 for codes 1, 15 and 22

Only enabled CORESETs and search space sets, and the size classes that an
enabled set monitors, are checked. A set monitors the classes in
``SS_CLASSES.CLASS_MASK`` and, for each of its configured cross-carrier
entries, the classes in that entry's ``CLASS_MASK``. Codes 9, 11 and 13 apply
to the cross-carrier entries and their classes as they apply to the set
itself, but code 10 applies only to the classes of ``SS_CLASSES``. The
classes that only cross-carrier entries name are checked by code 20.

.. list-table:: Configuration checks
   :header-rows: 1

   * - Code
     - Name
     - Fails when
   * - 1
     - ``LIST_SIZE``
     - ``GLOBAL.LIST_SIZE`` is not 1, 2, 4 or 8, or is above ``LIST_MAX``
   * - 2
     - ``CORESET_EMPTY``
     - an enabled CORESET has ``NUM_GROUPS`` of 0 or more than 45
   * - 3
     - ``DURATION``
     - an enabled CORESET has ``DURATION`` of 0
   * - 4
     - ``BUNDLE_SIZE``
     - ``BUNDLE_SIZE`` is not 6 for a non-interleaved CORESET, not 2 or 6 for an
       interleaved one of duration 1 or 2, or not 3 or 6 for duration 3
   * - 5
     - ``INTERLEAVER_SIZE``
     - an interleaved CORESET has ``INTERLEAVER_SIZE`` other than 2, 3 or 6
   * - 6
     - ``INTERLEAVER_C``
     - 6 × ``NUM_GROUPS`` × ``DURATION`` is not a multiple of
       ``BUNDLE_SIZE`` × ``INTERLEAVER_SIZE`` (interleaved CORESETs)
   * - 7
     - ``SHIFT_INDEX``
     - an interleaved CORESET has ``SHIFT_INDEX`` above 274
   * - 8
     - ``SET_CORESET``
     - an enabled search space set names a CORESET above 2 or a disabled one
   * - 9
     - ``CANDIDATE_COUNT``
     - an enabled set has a candidate count above 8
   * - 10
     - ``PAYLOAD_SIZE``
     - a monitored size class has ``PAYLOAD_SIZE`` outside 12 to 140
   * - 11
     - ``CLASS_RNTI``
     - a set monitors a size class with which it shares no enabled RNTI
       (``SS_CFG.RNTI_MASK & CLASS_CFG.RNTI_MASK`` over enabled entries is zero)
   * - 12
     - ``PS_RNTI``
     - more than one enabled RNTI entry has ``PS_RNTI`` set
   * - 13
     - ``FIELD``
     - a field of a monitored class has a width above 32, or offset plus
       width above ``PAYLOAD_SIZE``
   * - 14
     - ``WAKE_POSITION``
     - a class monitored by an enabled wake-up set has ``DORMANCY_BITS``
       above 5, or ``WAKE_POSITION`` + 1 + ``DORMANCY_BITS`` above
       ``PAYLOAD_SIZE``
   * - 16
     - ``CELL_NCI_ZERO``
     - a configured scheduled-cell entry (1 to 3) has ``N_CI`` of 0
   * - 17
     - ``CELL_NCI_DUP``
     - two configured scheduled-cell entries have the same ``N_CI``
   * - 18
     - ``SET_CELL_COMMON``
     - an enabled common set has a configured cross-carrier entry
   * - 19
     - ``SET_CELL_UNCONFIGURED``
     - an enabled set has a configured cross-carrier entry c whose
       scheduled-cell entry c is not configured
   * - 20
     - ``CELL_CLASS``
     - a configured cross-carrier entry of an enabled set names a class whose
       ``PAYLOAD_SIZE`` is outside 12 to 140 (0 means no payload size)
   * - 21
     - ``CIF_POSITION``
     - a monitored class has ``CIF_VALID`` set and ``CIF_POSITION`` + 3 above
       ``PAYLOAD_SIZE``
   * - 22
     - ``CORES``
     - ``GLOBAL.CORES`` is 0 or above ``DEC_CORES``
   * - 23
     - ``SET_CELL_WAKE``
     - an enabled wake-up set has a configured cross-carrier entry

The commit also records whether it changes the wake-up part of the
configuration, which consists of the following:

* ``WAKE_CTRL``
* the ``PS_RNTI`` flag of any RNTI entry, or its value where the flag is set
* any field of a search space set whose ``WAKE_UP`` bit is set before or after
  the commit, enabled or not

When such a commit takes effect, the wake-up history is cleared (see Wake-up
mode).

Occasion commands
-----------------

You write a command into ``CMD0`` and ``CMD1`` and then write 1 to
``CMD_PUSH.PUSH``. The queue holds ``OCC_QUEUE_DEPTH`` entries, each a command
or a commit marker, and entries leave it in the order they entered. If you
push to a full queue, the push returns ``PSLVERR``, the command is dropped,
and ``QUEUE_OVERFLOW`` is set in ``INT_STATUS``. The staging registers keep
their values after a push.

.. list-table:: Command fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``TAG``
     - 8
     - occasion tag, echoed in the records, the release and the abort
   * - ``SLOT``
     - 7
     - slot number in the frame, 0 to 10 × 2^μ − 1
   * - ``CORESET``
     - 2
     - CORESET of the occasion, which contains all candidates of the command
   * - ``SEARCH_SPACE_MASK``
     - 10
     - search space sets monitored in this occasion
   * - ``CELL_MASK``
     - 4
     - scheduled-cell entries monitored in this occasion, bit 0 for the
       scheduling cell
   * - ``LLR_BASE``
     - 10
     - beat address of the first symbol row of the occasion in the LLR buffer
   * - ``WAKE_OCCASION``
     - 1
     - the occasion is a wake-up occasion
   * - ``WINDOW_TAG``
     - 8
     - wake-up window the occasion belongs to
   * - ``WINDOW_LAST``
     - 1
     - the occasion is the last of its window. A window stays current after
       its ``WINDOW_LAST`` command until a wake-up command with another
       ``WINDOW_TAG`` arrives, so consecutive windows must have different
       tags.

Each accepted command produces one summary record, and only one, even if it
fails the command checks, is flushed or is aborted. A command fails, with
status ``CMD_ERROR``, no candidates and a raw count of 0 in its summary, when
the first of these checks applies (a ``CORESET`` value of 3 counts as
disabled):

.. list-table:: Command checks
   :header-rows: 1

   * - Code
     - Name
     - Fails when
   * - 1
     - ``CORESET_DISABLED``
     - the command's CORESET is disabled in the active configuration
   * - 4
     - ``SLOT_RANGE``
     - ``SLOT`` is not below 10 × 2^μ
   * - 5
     - ``EMPTY_MASK``
     - ``SEARCH_SPACE_MASK`` is zero
   * - 8
     - ``CELL_MASK``
     - ``CELL_MASK`` is zero, or names an entry 1 to 3 that is not
       configured in the cell table
   * - 2
     - ``SET_NOT_ON_CORESET``
     - a masked set is disabled or belongs to another CORESET
   * - 3
     - ``FOOTPRINT``
     - ``LLR_BASE`` + ``DURATION`` × row stride is above 1,024
   * - 6
     - ``RAW_LIMIT``
     - the entries that the command searches add up to more than 96
       candidates
   * - 7
     - ``CANDIDATE_LIMIT``
     - more than 64 candidates remain to decode after duplicate merging

If you write ``CTRL.FLUSH``, all commands in the queue at that time are
marked as flushed. Commit markers are not affected and take effect in their
place. A flushed command leaves the queue in its turn and produces only its
summary record, which has status ``FLUSHED``, no candidates, and the epoch in
force at its place in the queue. A command that leaves the queue in the same
cycle as the flush write is not flushed.

Candidates
----------

A search space set has up to four entries, one per scheduled cell. Entry 0
is the scheduling cell itself, with n_CI = 0, the counts of ``SS_COUNTS`` and
the classes of ``SS_CLASSES``. Entries 1 to 3 are the cross-carrier entries of
a UE-specific set that is not a wake-up set. An entry c of set s takes part
when ``SS_CELL_CFG(s, c).CONFIGURED`` is set, with its own counts and classes
and the n_CI of cell table entry c. A command searches the entries that both
its ``SEARCH_SPACE_MASK`` and its ``CELL_MASK`` name. An entry that is
configured but left out of ``CELL_MASK`` produces no candidates, but it still
counts toward M_max below.

The candidates of a command are numbered in the order below, and this number
is the raw candidate index used in all records. They are ordered by search
space set in increasing index (masked sets only), then by entry 0 to 3
(entries that take part and are masked), then by aggregation level 1, 2, 4,
8, 16, then by size class in increasing index (classes in the entry's class
mask), and then by candidate index m from 0 to M − 1, where M is the count of
the entry for that level.

For candidate m of entry c at aggregation level L in CORESET p with N_CCE =
``NUM_GROUPS`` × ``DURATION`` CCEs, the first CCE follows TS 38.213 section
10.1:

   first CCE = L × ((Y + ⌊m × N_CCE / (L × M_max)⌋ + n_CI) mod ⌊N_CCE / L⌋)

M_max is the largest count at level L over entry 0 and the configured
cross-carrier entries of the set, whatever ``CELL_MASK`` holds. For a set
without cross-carrier entries, M_max is its own count, as in release 1.0.

Y is 0 for a common set. For a UE-specific set, Y = (A_p^(n+1) × C-RNTI) mod
65,537, with n the slot of the command and A_p equal to 39,827, 39,829 and
39,839 for CORESET 0, 1 and 2.

A candidate is ``INFEASIBLE`` when L is above N_CCE, or when K = A + 24 is
above E = 108 × L, with A the payload size of its class. Its first CCE is
then reported as zero.

A feasible candidate is a ``DUPLICATE`` of the first earlier feasible,
non-duplicate candidate of the same command with the same first CCE,
aggregation level, payload size and scrambling kind (common or UE-specific,
see Descrambling), where either both have the same size class or neither is a
wake-up candidate. For this rule, a candidate is a wake-up candidate when its
own set is a wake-up set in a wake-up occasion whose configuration has
``WAKE_CTRL.ENABLE`` set (see Wake-up mode). The earlier candidate keeps its
size class and adds the search space set, the entry and the RNTIs of the
duplicate to its set mask, cell mask and RNTI set. It stays a wake-up
candidate only if both are wake-up candidates. The remaining candidates are
the decodes of the command. The RNTI set of a candidate holds the enabled RNTI
entries whose bits are set in both the set's ``RNTI_MASK`` and the class's
``RNTI_MASK``.

A command holds at most 96 raw candidates and 64 decodes. One serving cell
needs at most 44 decodes in a slot (TS 38.213 Table 10.1-2), so one cell
always fits a command. When an occasion needs more, push it as several
commands with disjoint ``CELL_MASK`` values over the same ``LLR_BASE``.
Duplicates are not found across commands, and the LLR region stays in use
until the release of the last of those commands.

LLR buffer
----------

The demodulator writes the CORESET of the occasion as one row per OFDM symbol.
A row holds the PRBs of the CORESET in increasing frequency with 18 LLRs per
PRB, which are the two LLRs of each of the nine data resource elements in
increasing subcarrier order (subcarriers 0, 2, 3, 4, 6, 7, 8, 10 and 11, with
the DM-RS on 1, 5 and 9 removed). A row starts on a beat. With N_PRB =
6 × ``NUM_GROUPS``, the row stride is N_PRB + ⌈N_PRB / 8⌉ beats, and symbol l
starts at beat ``LLR_BASE`` + l × stride. LLR j of a row is byte j mod 16
(bits 8(j mod 16) + 7 down to 8(j mod 16)) of beat ⌊j / 16⌋ of the row. An
LLR is 8-bit two's complement, positive when the bit is more likely 0, and
−128 is read as −127.

The read port has no stall and no error. Data for a read enabled at cycle t is
on ``llr_rsp_i.data`` at cycle t + ``LLR_READ_LATENCY``.

The buffer cannot wait for the block. When no candidate of an accepted command
can be fetched any more and all reads issued for it have returned, the block
writes the tag of the command to ``LLR_RELEASE.TAG``, increments
``LLR_RELEASE.COUNT`` and sets ``INT_STATUS.LLR_RELEASE``. Releases come in
queue order for all accepted commands, including those that read nothing
(command errors, flushed commands, commands whose candidates are all
skipped). You must not overwrite the part of the buffer that a command uses
before its release.

REG bundles and transmit order
------------------------------

REGs of a CORESET are numbered time first. REG r lies in PRB ⌊r / D⌋ and
symbol r mod D of the CORESET, with D = ``DURATION``. Bundle b of size L_B
(``BUNDLE_SIZE``) holds REGs b × L_B to b × L_B + L_B − 1. CCE j holds the
bundles f(6j / L_B + i) for i from 0 to 6 / L_B − 1, where f(x) = x for a
non-interleaved CORESET. For an interleaved CORESET with R =
``INTERLEAVER_SIZE``, N_REG = 6 × ``NUM_GROUPS`` × D and C = N_REG / (L_B ×
R), x = cR + r with r in 0 to R − 1 and c in 0 to C − 1 maps to
f(x) = (rC + c + ``SHIFT_INDEX``) mod (N_REG / L_B).

The E = 108 × L soft bits of a candidate are taken in the order of TS 38.211
section 7.3.2.5. For each symbol of the CORESET in turn, the PRBs that REGs of
the candidate occupy in that symbol are taken in increasing frequency, each
with its 18 LLRs in row order.

Descrambling
------------

Soft bit i of a candidate (i from 0) is negated when bit i of the scrambling
sequence c of TS 38.211 section 5.2.1 is 1, after −128 has been read as −127.
The sequence starts at bit 0 for each candidate, with c_init = (n_RNTI ×
2^16 + n_ID) mod 2^31. n_ID is ``SCRAMBLING_ID`` when ``SCRAMBLING_ID_VALID``
is set for the CORESET, and ``GLOBAL.CELL_ID`` otherwise. n_RNTI is the C-RNTI
for a UE-specific set in a CORESET with ``SCRAMBLING_ID_VALID``, and 0
otherwise. Candidates of a UE-specific set in such a CORESET have UE-specific
scrambling, and all other candidates have common scrambling.

Rate recovery and code construction
-----------------------------------

The payload size A of the class of the candidate gives K = A + 24, and
E = 108 × L. The mother code length N = 2^n follows TS 38.212 section 5.3.1
with n_max = 9 and n_min = 5. The E soft bits e_k are combined into N
positions of the rate-matching buffer per TS 38.212 section 5.4.1.2, in one
of three modes:

* In repetition (E ≥ N), e_k adds to position k mod N.
* In puncturing (E < N and 16K ≤ 7E), e_k goes to position k + N − E, and the
  first N − E positions are 0.
* In shortening (all other cases), e_k goes to position k, and the last N − E
  positions are +127.

Sums are exact and then clipped to −127 to +127. Position j of the buffer is
codeword bit J(j) of the sub-block interleaver of TS 38.212 section 5.4.1.1.
The frozen set follows TS 38.212 sections 5.3.1.2 and 5.4.1.1 with no parity
check bits. The punctured or shortened positions and the extra pre-frozen
positions of the puncturing case are frozen first, and the K most reliable of
the remaining positions carry information. The K bits (payload, then 24 CRC
bits) are interleaved per TS 38.212 section 5.3.1.1 with K_IL,max = 164 and
placed on the information positions in increasing index.

The CRC is CRC24C over 24 ones followed by the payload, and the last 16 CRC
bits are XORed with the RNTI, most significant bit first. A candidate passes
for RNTI entry r when the decoded word satisfies the CRC with the value of r.

Trial order and dispositions
----------------------------

Commands are processed in queue order, and the candidates of one command are
decoded before those of the next. Within a command, the decodes of normal
candidates run first, in raw index order, and then the wake-up candidates in
the order given under Wake-up mode. Records come out in this order. The
summary record of a command follows its DCI records and comes before the
records of the next command.

The block has ``DEC_CORES`` decoder cores, and ``GLOBAL.CORES`` sets how many
of them the decodes of an epoch use. Decodes start in issue order, each on a
free core once its soft bits are recovered, so with two cores two decodes run
at once and a later decode can finish before an earlier one. Outcomes still
reach the disposition table in issue order. For any sequence of accesses that
places no abort, flush or power-controller stall by cycle count, the records,
dispositions, decisions, releases and counters are the same with one core and
with two. Where such an event is placed by cycle count, its result follows
from the points that this document uses to state it (outcomes that have
reached the disposition table, which ``CNT_TRIALS`` counts, and commands that
have left the queue, which ``QUEUE_STATUS.LEVEL`` shows). These points move
with the core count, so the same cycle can give a different, equally allowed
result.

Each candidate of a command receives one disposition, and only one, which is
written into the summary record. The dispositions are:

.. list-table::
   :header-rows: 1

   * - Code
     - Disposition
     - Meaning
   * - 1
     - ``HIT``
     - decoded and passed the CRC for an RNTI of the candidate, and a DCI
       record was written
   * - 2
     - ``CRC_FAIL``
     - decoded, no path passed
   * - 3
     - ``EARLY_STOP``
     - decoding ended because all paths had failed a CRC bit
   * - 4
     - ``DUPLICATE``
     - same CCEs, payload size and scrambling as an earlier candidate
   * - 5
     - ``INFEASIBLE``
     - the aggregation level does not fit the CORESET, or K > E
   * - 6
     - ``FOUND``
     - wake-up candidate not tried because the 2_6 DCI was found in this
       occasion
   * - 7
     - ``BUDGET``
     - wake-up candidate not tried because the try budget of the occasion was
       spent
   * - 8
     - ``WINDOW``
     - wake-up candidate not tried because its window was already decided
   * - 9
     - ``ABORTED``
     - removed by an abort

Wake-up mode
------------

A wake-up candidate is a decode whose search space sets are all wake-up sets
(``SS_CFG.WAKE_UP``), in a command with ``WAKE_OCCASION`` set whose
configuration has ``WAKE_CTRL.ENABLE`` set. All other candidates are normal
candidates, including one merged from a wake-up set and a normal set.

A wake hit is a ``HIT`` of a wake-up candidate whose matched RNTI entry has
``PS_RNTI`` set. The block keeps the last four wake hits, most recent first,
each as the (search space set, aggregation level, m) of the hit candidate,
where the set is the lowest-numbered set of the candidate. A new hit moves an
equal entry to the front. Because the key names no scheduled cell, a wake-up
set has entry 0 only, and the commit refuses a cross-carrier entry on it with
code 23. DCI format 2_6 carries no carrier indicator either (TS 38.212 section
7.3.1.3.7), and it applies to the scheduling cell (TS 38.213 section 10.3). A
commit that changes the wake-up configuration clears the history when the
first command behind the commit starts, so the commands ahead of it keep the
history for all their tries. A wake hit from a command older than that commit
is not entered.

The wake-up candidates of a command are tried in history order (for each
history entry, the candidates that match it, in raw order), and then the
others in raw order. A try is issued only when all earlier wake-up tries, of
this and of earlier commands, have returned their outcomes, and when the
decision queue has room for a decision (see Power sideband). No decode is
therefore spent on a candidate that an earlier hit makes unnecessary.

The block follows one window at a time. After reset no window is current, so
the first wake-up command closes none. When the ``WINDOW_TAG`` of a wake-up
command differs from the current window, the current window is closed first.
If that window is still undecided once all earlier wake-up outcomes are in,
the default decision is sent for it. Then the following rules apply:

* If the window is already decided, all wake-up candidates of the command are
  ``WINDOW``.
* The first wake hit decides the window. Its decision is sent, and the
  untried wake-up candidates of the command are ``FOUND``.
* A ``HIT`` by another RNTI is reported as a normal DCI, and the search goes
  on.
* When ``WAKE_CTRL.BUDGET`` is not zero, the history holds an entry and the
  previous window was decided by a wake hit, each command tries at most
  ``BUDGET`` wake-up candidates, and the rest are ``BUDGET``. Otherwise, all
  wake-up candidates are tried until a wake hit.
* When a command with ``WINDOW_LAST`` completes and its window is still
  undecided, the default decision is sent.

A command with ``CMD_ERROR`` status that has ``WAKE_OCCASION`` set, in a
configuration with ``WAKE_CTRL.ENABLE``, takes part in the window rules like
any other command (a new tag closes the current window, and ``WINDOW_LAST``
sends the default). A flushed command does not touch the window state.

A default decision carries ``WAKE_CTRL.DEFAULT_WAKE`` of the configuration of
the command that sends it (for a window closed by a new tag, the command with
the new tag), no dormancy bits, and ``from_hit`` low. A decision reaches the
decision queue before the summary record of the command that made it, and
``INT_STATUS.WAKE`` is set when a decision enters the queue.

``DUPLICATE`` and ``INFEASIBLE`` are given when the candidate list is built.
``FOUND`` is given with the outcome of the wake hit, and ``BUDGET`` with the
outcome of the last try that the budget allows. ``WINDOW`` is given where the
first try of the command would be issued. That is once the block has issued
every decode of the earlier commands and every normal decode of the command,
and every earlier wake-up try has returned its outcome. A try of an aborted
command counts too, although its outcome is discarded. Unlike a try, ``WINDOW``
does not wait for room in the decision queue. When the command has
normal decodes, this place always comes before the outcome of the last of
them returns, but it can come well after that decode was issued.

An abort that comes before one of these dispositions is given turns the
candidates into ``ABORTED``. An abort that comes after it leaves the
disposition, and the summary has status ``ABORTED``.

Power sideband
--------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``valid``
     - a decision is presented
   * - ``wake``
     - wake-up indication, which is payload bit ``WAKE_POSITION`` of a wake
       hit, or the default
   * - ``dormancy``
     - bit d is payload bit ``WAKE_POSITION`` + 1 + d for d below
       ``DORMANCY_BITS``, other bits 0
   * - ``dormancy_valid``
     - the decision comes from a wake hit
   * - ``window_tag``
     - window the decision belongs to
   * - ``from_hit``
     - the decision comes from a wake hit, not from the default

A decision is presented with ``valid`` high and held unchanged until the cycle
in which ``ready`` is high. Decisions are presented in the order they were
made, from a queue of four. No decision is dropped. When the queue has no
free entry, the block issues no further wake-up try and sends no default
until you accept a decision. The command that waits for the entry still has
its normal decodes issued and their DCI records written, because these come
ahead of its tries and its defaults. Its summary record and all decodes of
later commands, normal ones included, wait for the entry. A power
controller that holds ``ready`` low therefore stalls every later command once
a try or a default needs room, and the occasion queue fills behind them.

Records
-------

Records are 64 bytes, written as one 8-beat INCR burst (``AWLEN`` 7,
``AWSIZE`` 3, ``AWCACHE`` and ``AWPROT`` 0, all strobes set) to a slot of the
ring. Word w of a record is beat w, at byte offset 8w. Bits not listed are
zero.

.. list-table:: DCI record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - type, 1
   * - 0
     - 15:8
     - occasion tag
   * - 0
     - 22:16
     - raw candidate index
   * - 0
     - 27:24
     - search space set (lowest of the candidate's sets)
   * - 0
     - 30:28
     - log2 of the aggregation level
   * - 0
     - 35:32
     - size class
   * - 0
     - 38:36
     - candidate index m
   * - 0
     - 47:40
     - first CCE
   * - 0
     - 55:48
     - payload size A
   * - 0
     - 58:56
     - matched RNTI entry
   * - 1
     - 15:0
     - matched RNTI value
   * - 1
     - 27:16
     - path metric of the winning path
   * - 1
     - 39:32
     - epoch
   * - 1
     - 46:40
     - slot
   * - 1
     - 57:48
     - search space set mask of the candidate
   * - 2 to 4
     - all
     - payload bit a_i at word 2 + ⌊i / 64⌋, bit i mod 64
   * - 5
     - 31:0, 63:32
     - fields 0 and 1
   * - 6
     - 31:0, 63:32
     - fields 2 and 3
   * - 7
     - 0
     - the record made a wake-up decision
   * - 7
     - 1
     - wake-up bit (when bit 0 is set)
   * - 7
     - 6:2
     - dormancy bits, bit 2 + d for dormancy bit d (when bit 0 is set)
   * - 7
     - 15:8
     - window tag (when bit 0 is set)
   * - 7
     - 19:16
     - cell mask of the candidate (entries it stands for after duplicate
       merging)
   * - 7
     - 20
     - ``CIF_VALID`` of the size class
   * - 7
     - 23:21
     - carrier indicator, payload bits a_p to a_(p+2) with p =
       ``CIF_POSITION`` and a_p the most significant (when bit 20 is set)
   * - 7
     - 24
     - the carrier indicator matches the n_CI of no entry of the cell mask
       (when bit 20 is set). The record is written all the same.

A field with width w and offset o is the payload bits a_o to a_(o+w−1), with
a_o as the most significant bit, right-aligned and zero-extended. A field of
width 0 reads 0.

.. list-table:: Summary record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - type, 2
   * - 0
     - 15:8
     - occasion tag
   * - 0
     - 17:16
     - status: 0 OK, 1 ``CMD_ERROR``, 2 ``FLUSHED``, 3 ``ABORTED``
   * - 0
     - 23:20
     - command error code
   * - 0
     - 31:24
     - epoch
   * - 0
     - 38:32
     - slot
   * - 0
     - 46:40
     - number of candidates (raw)
   * - 0
     - 54:48
     - candidates decoded to an outcome (``HIT``, ``CRC_FAIL``, ``EARLY_STOP``)
   * - 0
     - 62:56
     - number of ``HIT``
   * - 1
     - 7:0
     - window tag
   * - 1
     - 8
     - wake-up occasion
   * - 1
     - 9
     - last occasion of the window
   * - 1
     - 15:12
     - ``CELL_MASK`` of the command
   * - 2 to 7
     - all
     - disposition of raw candidate i in word 2 + ⌊i / 16⌋, bits 4(i mod 16)
       + 3 down to 4(i mod 16), and 0 past the last candidate

Report ring
-----------

The ring holds 2^``RING_SIZE`` slots of 64 bytes from ``RING_BASE``.
``RING_WR_PTR`` and ``RING_RD_PTR`` are 16-bit counts of slots written and
read, and slot index = pointer mod 2^``RING_SIZE``. The writer issues a record
only while fewer than 2^``RING_SIZE`` slots are unread. Otherwise, it waits
and sets ``INT_STATUS.RING_FULL`` when it starts to wait, and the pipeline
behind it backs up. No record is dropped. Records are written in the order
they were made, and ``RING_WR_PTR`` advances in slot order past a slot only
when the write response of that slot was OKAY. As a result, software never
reads a slot before its data is in memory. ``INT_STATUS.OCC_DONE`` is set
when the pointer passes a summary record.

A write response other than OKAY halts the writer. ``AXI_ERROR.HALTED`` is
set, ``AXI_ERROR.INDEX`` holds the pointer value of the failed slot, and
``INT_STATUS.AXI_ERROR`` is set. Bursts already in flight complete. When you
write ``CTRL.AXI_ERROR_CLEAR``, ``HALTED`` clears in time for the next APB
access to read it as 0. The writer then writes again, in slot order, each
record from the failed slot on whose response was not OKAY, and then goes on.
You can write ``RING_BASE`` and ``RING_SIZE`` only while the writer is idle
(no record pending or in flight), and a write to either sets both pointers to
zero.

Abort
-----

You abort a command by writing ``CTRL`` with ``ABORT`` set and ``ABORT_TAG`` =
t. The command with tag t is aborted if its candidate list has been built and
its summary has not yet been made. Otherwise, the abort has no effect. All
candidates of that command without a disposition become ``ABORTED``, including
decodes in flight, and no DCI record is written for them after the abort. A
running decode of that command ends within 16 cycles. The summary has status
``ABORTED``, and the next command starts. Trials of the command that the LLR
fetch has already taken are still read, and they are discarded in the decoder
cores. The LLR release therefore follows once the reads of those trials have
returned, not only the reads issued before the abort. An aborted wake-up
command completes its window as any other command does.

With two cores, trials of the command can wait in a trial context, run on
either core and wait as finished outcomes behind an earlier decode. Each of
them becomes ``ABORTED`` by the rule above unless its outcome reached the
disposition table before the abort took effect, and outcomes still reach the
table in issue order.

If two commands in the block carry tag t, the abort goes to the older one, and
the younger one is decoded and reported as if no abort had been written. This
holds when the older command failed the command checks, where the abort has no
effect on it, and when it has already been aborted but its summary is not yet
made, where a second abort of t has no effect. Once the summary of the older
command is made, it no longer counts, and a later abort of t goes to the
younger one. The summary of a command is made when it leaves the command's
place in the block for the record path. While the ring is full, that path
holds at most two summaries behind the ring. When two summaries wait there,
the summary of a third command finds no room and is not yet made. A flushed
command never has its candidate list built, and an abort therefore passes over
it.

Decoder clock
-------------

Each decoder core (list decoder, path-metric sorter and CRC check) runs on a
gated copy of ``clk_i`` of its own. The block opens a core's gate itself
whenever the core has work. No setting of ``CLK_CTRL`` therefore changes a
record, decision, release or counter, and ``CLK_CTRL`` only sets how long a
gate stays open after the work is done. A core has work in a cycle when:

* a trial context whose soft bits have been rate-recovered is handed to the
  core, which opens the gate before the decode starts
* a decode runs on the core, or its outcome waits to be taken, until the
  context is released
* an abort takes effect (see Abort), for one cycle, on every core

A core that is never handed a context, such as core 1 in an epoch with
``GLOBAL.CORES`` = 1, has work only in the cycles of an abort.

The gated clock gives a core the rising edge that ends a cycle if one of
the following holds in that cycle, and no edge otherwise:

* the core has work
* the cycle is one of the first ``HOLDOFF`` cycles after the last cycle in
  which the core had work (with ``HOLDOFF`` = h, the gate stays open for
  h idle cycles and closes in the next one, and with h = 0 it closes in the
  first idle cycle)
* ``FORCE_CLOCK`` is set, which turns gating off
* the internal reset is asserted (every core is clocked in reset)
* ``test_enable_i`` is high

When you write ``CLK_CTRL``, the new setting takes effect from the cycle after
the APB transfer that writes it. Each core samples ``HOLDOFF`` in each cycle in
which it has work. A new value therefore applies to a core from its next cycle
with work, and an idle period that has already started keeps the value
sampled in its last cycle with work. Hold-off cycles pass while
``FORCE_CLOCK`` is set. If you clear ``FORCE_CLOCK``, the gate of a core
therefore closes at once unless the core has work or hold-off cycles of its
own are still left. After reset, ``CLK_CTRL`` is zero, which means gating on
with no hold-off.

Requests that meet
------------------

The table gives the outcome where two requests meet.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit and push
     - APB serializes them, and the marker sits between the commands in write
       order
   * - flush and a command leaving the queue
     - the leaving command is not flushed
   * - a push or commit whose APB setup phase meets the head leaving a full
       queue
     - the push or the marker is taken, because the block decides the access
       in its setup phase with the entry already free
   * - abort and the last decode of the command finishing
     - an outcome that reaches the disposition table before the abort, or in
       the same cycle, keeps its disposition, and so do the ``FOUND`` and
       ``BUDGET`` dispositions that it decides. Later outcomes become
       ``ABORTED``. An abort after the summary was made has no effect.
   * - ring full and a write error
     - the writer waits for both a free slot and the clear, and their order is
       free
   * - a write error and the clear of an earlier one
     - a response other than OKAY that arrives while ``HALTED`` is set, up to
       and including the cycle after the access phase of the write that
       clears it, leaves
       ``INDEX`` and ``INT_STATUS.AXI_ERROR`` as they are and does not halt the
       writer again. Its slot is written again with the others after the clear
   * - two decisions close together
     - both are queued and presented in order
   * - two interrupt events in one cycle
     - both bits are set
   * - you clear an ``INT_STATUS`` bit as its event recurs
     - the bit stays set

Registers
---------

All registers are 32 bits. The access types are RW (read-write), RO
(read-only), W1C (write one to clear), WO (write-only, reads return 0) and S
(shadow, see Configuration and commit).

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 31:0 0x504C5701
   * - 0x004
     - ``CTRL``
     - WO
     - 0 ``COMMIT``, 1 ``FLUSH``, 2 ``ABORT``, 3 ``AXI_ERROR_CLEAR``,
       15:8 ``ABORT_TAG``. If you set several bits, they act in the order
       flush, commit, abort, clear. A byte whose strobe is low is written
       as 0.
   * - 0x008
     - ``STATUS``
     - RO
     - 0 ``COMMIT_PENDING``, 1 ``FIRST_TAG_VALID``, 15:8 ``EPOCH``,
       23:16 ``FIRST_TAG`` (tag of the first command of the active epoch)
   * - 0x00C
     - ``INT_STATUS``
     - W1C
     - 0 ``OCC_DONE``, 1 ``LLR_RELEASE``, 2 ``QUEUE_OVERFLOW``,
       3 ``CFG_ERROR``, 4 ``AXI_ERROR``, 5 ``RING_FULL``, 6 ``WAKE``
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - 6:0, as ``INT_STATUS``
   * - 0x014
     - ``CFG_ERROR``
     - RO
     - 4:0 ``CODE``, 11:8 ``INDEX``
   * - 0x018
     - ``LLR_RELEASE``
     - RO
     - 7:0 ``TAG``, 15:8 ``COUNT``
   * - 0x01C
     - ``QUEUE_STATUS``
     - RO
     - 3:0 ``LEVEL`` (entries in the queue, markers included)
   * - 0x020
     - ``CMD0``
     - RW
     - 7:0 ``TAG``, 14:8 ``SLOT``, 17:16 ``CORESET``, 20 ``WAKE_OCCASION``,
       21 ``WINDOW_LAST``, 31:24 ``WINDOW_TAG``
   * - 0x024
     - ``CMD1``
     - RW
     - 9:0 ``SEARCH_SPACE_MASK``, 25:16 ``LLR_BASE``, 31:28 ``CELL_MASK``
   * - 0x02C
     - ``CMD_PUSH``
     - WO
     - 0 ``PUSH``
   * - 0x040
     - ``RING_BASE``
     - RW
     - 31:6 base address, 64-byte aligned
   * - 0x044
     - ``RING_SIZE``
     - RW
     - 3:0 log2 of the number of slots
   * - 0x048
     - ``RING_RD_PTR``
     - RW
     - 15:0 slots read by software
   * - 0x04C
     - ``RING_WR_PTR``
     - RO
     - 15:0 slots written
   * - 0x050
     - ``AXI_ERROR``
     - RO
     - 0 ``HALTED``, 31:16 ``INDEX``
   * - 0x054
     - ``CLK_CTRL``
     - RW
     - 0 ``FORCE_CLOCK``, 15:8 ``HOLDOFF`` (idle cycles the clock of a
       decoder core stays on after the work of that core, see Decoder clock)
   * - 0x060
     - ``CNT_OCCASIONS``
     - RO
     - summary records that ``RING_WR_PTR`` has passed
   * - 0x064
     - ``CNT_TRIALS``
     - RO
     - decodes that returned an outcome
   * - 0x068
     - ``CNT_HITS``
     - RO
     - decodes that returned ``HIT``
   * - 0x06C
     - ``CNT_DECISIONS``
     - RO
     - wake-up decisions queued

The counters wrap and reset to zero. ``INT_STATUS`` bits are set by events
and stay set until you clear them. A register or ``INT_STATUS`` bit shows an
event to a read whose setup phase comes two or more cycles after it (after
the handshake, for a write response), and the writer is idle two cycles after
the response of its last record. If you write ``RING_RD_PTR`` with a value
more than 2^``RING_SIZE`` slots behind ``RING_WR_PTR``, the value is taken as
written, and you must not write such a value.

.. list-table:: Configuration (shadow)
   :header-rows: 1

   * - Address
     - Name
     - Fields
   * - 0x100
     - ``GLOBAL``
     - 1:0 ``NUMEROLOGY`` (μ, 15 × 2^μ kHz), 7:4 ``LIST_SIZE``,
       25:16 ``CELL_ID``, 29:28 ``CORES`` (decoder cores the epoch uses)
   * - 0x104
     - ``C_RNTI``
     - 15:0
   * - 0x108
     - ``WAKE_CTRL``
     - 0 ``ENABLE``, 7:4 ``BUDGET`` (0 = no limit), 8 ``DEFAULT_WAKE``
   * - 0x110 + 4c
     - ``CELL`` (scheduled-cell entry c, 1 to 3)
     - 2:0 ``N_CI``, 31 ``CONFIGURED``
   * - 0x140 + 16p
     - ``CS_CFG`` (CORESET p, 0 to 2)
     - 5:0 ``NUM_GROUPS`` (6-PRB groups), 9:8 ``DURATION``, 12 ``INTERLEAVED``,
       18:16 ``BUNDLE_SIZE``, 22:20 ``INTERLEAVER_SIZE``, 31 ``ENABLE``
   * - 0x144 + 16p
     - ``CS_SHIFT``
     - 8:0 ``SHIFT_INDEX``
   * - 0x148 + 16p
     - ``CS_SCRAMBLING``
     - 15:0 ``SCRAMBLING_ID``, 31 ``SCRAMBLING_ID_VALID``
   * - 0x200 + 16s
     - ``SS_CFG`` (set s, 0 to 9)
     - 1:0 ``CORESET``, 4 ``COMMON``, 5 ``WAKE_UP``, 23:16 ``RNTI_MASK``,
       31 ``ENABLE``
   * - 0x204 + 16s
     - ``SS_COUNTS``
     - 4j + 3 down to 4j: candidates at aggregation level 2^j, j = 0 to 4
   * - 0x208 + 16s
     - ``SS_CLASSES``
     - 15:0 ``CLASS_MASK``
   * - 0x380 + 4r
     - ``RNTI`` (entry r, 0 to 7)
     - 15:0 ``VALUE``, 16 ``ENABLE``, 17 ``PS_RNTI``
   * - 0x400 + 32c
     - ``CLASS_CFG`` (class c, 0 to 15)
     - 7:0 ``PAYLOAD_SIZE``, 15:8 ``RNTI_MASK``, 23:16 ``WAKE_POSITION``,
       26:24 ``DORMANCY_BITS``
   * - 0x404 + 32c + 4f
     - ``CLASS_FIELD`` (field f, 0 to 3)
     - 7:0 ``OFFSET``, 13:8 ``WIDTH``
   * - 0x414 + 32c
     - ``CLASS_CIF``
     - 7:0 ``CIF_POSITION``, 31 ``CIF_VALID``
   * - 0x600 + 32s + 8c
     - ``SS_CELL_CFG`` (set s, cross-carrier entry c, 1 to 3)
     - 15:0 ``CLASS_MASK``, 31 ``CONFIGURED``
   * - 0x604 + 32s + 8c
     - ``SS_CELL_COUNTS``
     - as ``SS_COUNTS``, for the entry

All configuration registers reset to zero. Addresses not listed are
unmapped.
