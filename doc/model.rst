Plaster-WUS reference model
===========================

The reference model is the Python package ``plw_model`` in ``dv/model``. It
predicts at transaction level what the block does: the candidate list of an
occasion, the soft bits that each candidate reads, the decoder outcome bit for
bit, and the records, power decisions and LLR releases of the whole block. It
is written from the documents *Plaster-WUS interface specification* and
*Plaster-WUS decoder algorithm* alone. Where the two documents and the model
disagree, the documents decide.

You need Python 3.11 with NumPy, SciPy and py3gpp 0.6.0 (``make venv``
installs the pinned versions). Put ``dv/model`` on ``sys.path`` and import the
submodules that you need::

   import sys
   sys.path.insert(0, "dv/model")
   from plw_model import config, candidates, fetch, scramble, polar, decoder, block

Bits are passed as NumPy integer arrays of 0 and 1, and soft values as NumPy
integer arrays.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``config``
     - ``Config`` (mirrors ``plw_cfg_t``) with ``WakeCfg``, ``CellCfg``,
       ``CoresetCfg``, ``SearchSpaceCfg``, ``SsCellCfg``, ``ClassCfg``,
       ``FieldCfg`` and ``RntiCfg``, ``Command`` (mirrors ``plw_occ_cmd_t``),
       and conversion to and from the register image (``to_registers``,
       ``from_registers``)
   * - ``candidates``
     - ``generate(cfg, cmd)`` gives an ``OccasionList`` with the command
       status, error code, raw and distinct counts, both scrambling
       initializations and each ``Candidate`` in raw order. ``y_value``,
       ``m_max`` and ``first_cce`` give the hashing alone, ``entries`` the
       entries of a set that a command searches, and ``mergeable`` the class
       rule of duplicate merging.
   * - ``fetch``
     - ``llr_addresses`` gives the (beat, lane) of each soft bit of a
       candidate in transmit order. ``read_candidate`` reads these soft bits
       from a buffer image, and ``write_candidate`` places them in one.
   * - ``scramble``
     - ``sequence(c_init, length)`` and ``descramble(llrs, c_init)``
   * - ``polar``
     - ``code_params``, ``rate_recover``, ``frozen_mask``, ``interleaver``,
       ``crc_attach`` and ``encode``
   * - ``decoder``
     - ``decode(llr, frozen, K, A, L, rntis)`` gives an ``Outcome``
       (``HIT``, ``CRC_FAIL`` or ``EARLY_STOP``, matched RNTI entry, metric,
       decoded bits in decode order, and all passing paths and RNTI entries).
       ``schedule(frozen, L)`` gives the node decomposition and its counts,
       and ``bit_plan(K, A)`` gives the CRC work of each decoded bit.
   * - ``block``
     - ``Block``, the model of the whole block (see Block model)
   * - ``stimulus``
     - transmit helpers that build LLR buffer images from payloads, and
       soft bits on which two list paths pass the CRC
   * - ``scenario``
     - random configurations that pass the commit checks, and random
       commands for them
   * - ``reference``
     - a plain floating-point SC list decoder used as the reference in
       comparisons
   * - ``stats``
     - block error rate and false-detection counts with Clopper-Pearson bounds,
       batched channel and noise-only runs, and the wake-up comparison
   * - ``fastdec``
     - the fixed-point list decoder of ``decoder`` and the floating-point
       decoder of ``reference`` in C (``fastdec.c``), for the statistical runs
       only. It is built with the system C compiler at ``-O2`` on first use
       and called through ctypes. ``make test-stats`` checks it bit for bit
       against ``decoder`` and ``reference``.

Sources of each function
------------------------

Wherever py3gpp has the function, it is the independent implementation. The
rest is implemented from the TS section that the interface specification
names, because py3gpp 0.6.0 does not have it.

.. list-table::
   :header-rows: 1

   * - Function
     - Source
   * - CRC24C with the RNTI mask
     - py3gpp ``nrCRCEncode`` with its ``mask`` argument
   * - Polar transform and input interleaving
     - py3gpp ``nrPolarEncode`` (``iil=True``, ``nmax`` = log2 N) where no
       position is pre-frozen, and otherwise a transform written in the model,
       which is checked against py3gpp in the repetition case on each call
   * - Repetition rate matching
     - py3gpp ``nrRateMatchPolar``
   * - Reliability sequence, input interleaver pattern, sub-block interleaver
     - py3gpp ``helper`` tables and ``subblock_interleaving``
   * - Scrambling sequence
     - a Gold-sequence generator written in the model, checked against py3gpp
       ``nrPRBS``
   * - N selection, puncturing, shortening, pre-frozen set
     - TS 38.212 sections 5.3.1, 5.3.1.2 and 5.4.1 (py3gpp applies its
       frozen set without pre-freezing, and it fits only the repetition case)
   * - Search-space hashing, with the n_CI term and M_max
     - TS 38.213 section 10.1
   * - CCE-to-REG mapping and transmit order
     - TS 38.211 sections 7.3.2.2 and 7.3.2.5
   * - Candidate sizing, duplicate merging, command checks
     - the interface specification
   * - Fixed-point decoder
     - the decoder algorithm document

Block model
-----------

You drive ``Block`` with APB writes and reads and with the LLR buffer image.
It holds accepted commands and commit markers in an internal queue until you
call ``drain()``, which runs them in order as the block would with all the
time it needs. You must set ``block.llr_buffer`` (a 1,024 × 16 ``int8`` array)
before each push, because the model takes a copy of it at the push.
``Block(list_max=2)`` models a build of ``plw_top`` with ``LIST_MAX`` = 2, in
which the commit check also refuses larger list sizes. It takes 1, 2, 4 or 8,
and the default is 8.
``Block(queue_depth=4)`` models a build with ``OCC_QUEUE_DEPTH`` = 4, whose
queue refuses a push or commit once it holds four entries. The default is 8.
``Block(dec_cores=1)`` models a build with ``DEC_CORES`` = 1, whose commit
check refuses ``GLOBAL.CORES`` = 2. The default is 2. The core count changes
nothing else in the model, because the specification gives the same records,
dispositions, decisions, releases and counters with one core and with two.
After a drain, you read the results from these attributes:

.. list-table::
   :header-rows: 1

   * - Attribute
     - Contents
   * - ``records``
     - ``Record`` objects (kind ``DCI`` or ``SUMMARY``, tag, eight 64-bit
       words) in ring order. ``ring_address(i)`` gives the slot address of
       record *i* since the last ring reset.
   * - ``decisions``
     - power sideband decisions in order (wake, dormancy, dormancy valid,
       window tag, from hit)
   * - ``releases``
     - the tags of ``LLR_RELEASE`` in order
   * - ``trials``
     - each decode in issue order with its outcome

``apb_write`` returns the expected ``PSLVERR``, and ``apb_read`` returns the
expected data with a mask of the bits that the model predicts. Registers that
follow progress (``STATUS``, the ``OCC_DONE``, ``LLR_RELEASE`` and ``WAKE``
bits of ``INT_STATUS``, ``LLR_RELEASE``, ``QUEUE_STATUS``, ``RING_WR_PTR`` and
the counters) are predicted only while the queue of the model is empty, and
the prediction is then for a design that has finished everything drained so
far. The model leaves the ``RING_FULL`` and ``AXI_ERROR`` bits of
``INT_STATUS`` to the testbench.

The model sees no AXI response, and it predicts the ``AXI_ERROR`` register
from what you tell it. After you call ``axi_error_injected()``, the register
is not predicted until you report the halt with ``axi_error_seen(index)``,
where ``index`` is the pointer value of the halted slot. A later ``CTRL`` write
with ``AXI_ERROR_CLEAR`` clears ``HALTED`` after the ``FLUSH``, ``COMMIT`` and
``ABORT`` of the same write. ``INDEX`` is not predicted after the clear,
because the specification does not say what it holds then.

A summary that the model makes after ``axi_error_injected()`` sets
``OCC_DONE`` only once the model knows that ``RING_WR_PTR`` has passed it.
While the halt is reported, the pointer is predicted at ``INDEX``, and the
summaries in the slots before it have passed. The clear, or a sync of the
testbench that has read every record, lets the pointer pass the rest. Until
then, and after you clear ``OCC_DONE`` while the model cannot tell which of
these summaries have passed, ``OCC_DONE`` is not predicted.

A few outcomes depend on how far the design has progressed when a write
arrives. For these, you pass in what the design did, and the model follows it
where the model state alone cannot decide the case:

.. list-table::
   :header-rows: 1

   * - Case
     - Argument
   * - push or commit when the model's queue is full, commit while a commit is
       pending, ``RING_BASE`` or ``RING_SIZE`` write while commands are queued
     - ``dut_pslverr`` of ``apb_write``
   * - flush
     - ``flush_in_queue``, the number of the youngest undrained commands still
       in the design's queue (all of them by default)
   * - abort
     - ``abort_completed``, the number of decodes of the command whose
       outcome came before the abort (``None`` when the abort missed), and
       ``abort_window``, true when the abort came after the place of the
       first wake-up try of the command, where ``WINDOW`` is given

Where the model could decide and the design did otherwise, the case is noted
in ``block.mismatches``.

From ``abort_completed`` alone, the model can tell only that an abort after
the outcome of the last normal decode of a command came after the place of
its first wake-up try. For an abort of a command that meets a decided window
with no normal decode, or with fewer outcomes than normal decodes, you must
pass ``abort_window``, or ``drain()`` raises ``ValueError``. An
``abort_window`` of false after the last normal outcome is noted in
``block.mismatches``.

Cross-carrier scheduling
------------------------

``Config.cells`` is the scheduled-cell table, and ``SearchSpaceCfg.cells``
holds the cross-carrier entries of a set, each with its configured flag,
counts per level and class mask. Index c of both lists is scheduled-cell
entry c. Entry 0 is the scheduling cell, whose counts and classes are
``num_candidates`` and ``class_mask`` of the set, so element 0 of both lists
has no register and must keep its default (``to_registers`` refuses
anything else). ``Config.cores`` defaults to 1, and ``Command.cell_mask`` to
the scheduling cell alone, so a configuration or command written for release
1.0 keeps its meaning. ``ClassCfg`` gains ``cif_valid`` and
``cif_position``.

The candidate list follows TS 38.213 section 10.1 with the n_CI term and
M_max taken over entry 0 and the configured entries of the set, whatever the
command's cell mask. The entry order, the duplicate key on payload size, the
class rule for wake-up candidates, the command check on the cell mask, the
commit checks 16 to 23, and the record fields follow the interface
specification. ``Candidate`` carries its entry (``cell``), its ``n_ci``, the
entries it stands for after merging (``cell_mask``), its ``payload_size``, and
``own_wake``, which tells whether its own set is a wake-up set in a wake-up
occasion. The carrier indicator of a DCI record is read from the payload at
``CIF_POSITION``, and ``cif_mismatch`` compares it with the n_CI of every
entry of the candidate's cell mask.

Readings of open points
-----------------------

Where the specification leaves a choice, the model takes this reading:

* ``STATUS.FIRST_TAG`` is the tag of the first command that leaves the queue
  after the commit took effect (or after reset), flushed commands included.
* In duplicate merging, a candidate is a wake-up candidate when its own set
  is a wake-up set in a wake-up occasion with ``WAKE_CTRL.ENABLE`` set. A
  candidate that lost its wake-up status in an earlier merge therefore still
  keeps the candidates of another class out.
* Code 14 checks every class that an enabled wake-up set monitors, the
  classes of its configured cross-carrier entries included, because the
  specification defines a monitored class that way and names only code 10 as
  an exception.
* The wake-up part of the configuration includes the cross-carrier entries
  (``SS_CELL_CFG`` and ``SS_CELL_COUNTS``) and ``SS_CLASSES`` of a set whose
  ``WAKE_UP`` bit is set before or after the commit, as fields of that set.

Decoder figures
---------------

When you run ``make test-model``, it prints the node decomposition of the
worst trial (A = 140, aggregation level 16, N = 512) at L = 8, which has
16 Rate-0, 11 Rate-1, 12 repetition and 12 SPC nodes, 50 internal nodes and
119 list selections. The same target times one decode at N = 512 and L = 8
and requires it to take less than one second.

Decoder statistics
------------------

The module ``plw_model.stats`` holds the plain helper functions that the
statistical measurements use (floating-point rate recovery for the reference
decoder, and Clopper-Pearson bounds). The block error rate and
false-detection figures, with their trial counts and bounds, are given in the
document *Plaster-WUS decoder statistics*.

Self-checks
-----------

``make test-model`` runs ``dv/model/tests/run_checks.py``, which checks the
following:

* N selection against hand-worked cases
* the frozen set, the encoder and the CRC against py3gpp
* the interleaver property that each CRC bit follows all payload bits that it
  depends on (each K from 36 to 164)
* encode and decode at high SNR for N = 128, 256 and 512 in all three modes
  and at L = 1, 2, 4 and 8
* agreement of the fixed-point decoder at L = 1 with the floating-point SC
  decoder
* agreement with the floating-point list decoder at high SNR
* early stop
* the hashing against hand-worked values of TS 38.213 section 10.1
* the scrambling sequence against py3gpp ``nrPRBS``
* the REG mapping against hand-worked cases
* a case where two list paths pass the CRC
* the false-detection rate with 8 CRC bits checked, against L × 2^-8
  (800 noise-only decodes)
* a coarse BLER comparison at one point (fixed point at 5.5 dB against
  floating point at 5.25 dB, A = 12, 300 trials each)
* block scenarios (records, commit order, queue overflow at depths 8 and 4,
  flush, command errors, abort, wake-up windows, and random configurations in
  which each DCI placed in the LLR buffer must be found)
* cross-carrier scheduling: the candidate list of 200 random occasions with
  scheduled cells against a direct evaluation of TS 38.213 section 10.1 (Y by
  its recursion, the floor on exact fractions), M_max from a scheduled cell
  moving the scheduling cell's own candidates whatever the cell mask,
  duplicates of equal payload sizes in different classes across cells, the
  wake-up class rule, every new commit refusal with its index, the cell-mask
  command error, the carrier indicator and its mismatch flag, and random
  occasions with scheduled cells in which each DCI placed must be found with
  the expected cell mask and carrier indicator

The comparison with the floating-point SC decoder skips trials in which an
internal value of the floating-point decoder exceeds 127, and trials with a
tie at a Rate-1 or SPC node (an input of zero, or two equal smallest
magnitudes at an SPC node with odd parity). In such a tie both decisions are
equally good, and the two decoders may take different ones.

The block scenarios check the model against the rules of the interface
specification as the model reads them. They do not check timing, which only
the RTL testbenches see.

``make test-model-polar`` compares the N selection, frozen set, rate
recovery and encoder of ``polar`` with a reference written separately from TS
38.212, on every code that the block decodes. The document *Plaster-WUS
verification* describes it under "Polar construction reference".

Register header
~~~~~~~~~~~~~~~

``make test-model`` also runs ``dv/model/tests/check_header.py``, which checks
the hand-written register header ``sw/plw_regs.h``. The script builds the
expected value of each name in the header from the model:

* register addresses from the constants of the model
* the fields of the configuration registers and the command words from where
  ``Config`` and ``Command`` place a field set to all ones
* the fields of the status registers from what the block model reads back
  with one piece of its state set to all ones
* ``CTRL.ABORT_TAG`` and ``CMD_PUSH.PUSH`` from the bits that reach an abort
  or a push
* the fields of ``CFG_ERROR``, ``AXI_ERROR`` and ``CLK_CTRL`` from the field
  layout that the block model keeps for them (``REGISTER_FIELDS``)
* each ``CFG_ERROR`` code from a configuration that fails that one check

The block model builds its reads of those three registers, and its writes of
``CLK_CTRL``, from that layout. The script reads each of their fields with the
model state behind it set to all ones and writes each ``CLK_CTRL`` field alone,
and it fails where the model does not follow its own layout. The script also
compares each named field, register address and check code of the
specification with the model, and it evaluates each indexed address of the
specification at every index that the model has. The specification gives the
fields of ``SS_CELL_COUNTS`` only as those of ``SS_COUNTS``, so the header
may define ``PLW_SS_CELL_COUNTS_LEVEL_SHIFT`` and ``_MASK`` or leave them
out, and they are compared where they are defined.

It then writes a C program that includes the header and prints each expected
name (with each index of the address macros), compiles it with the system C
compiler (``-std=c99 -Wall -Wextra -Werror -pedantic``), and compares the
output with the model. You can set ``CC`` to choose another compiler. The
target fails on a value that differs, on an expected name that the header
lacks, on a name in the header that the model does not know, and on a header
that does not compile.
