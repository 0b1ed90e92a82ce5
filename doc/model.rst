Plaster-WUS reference model
===========================

The reference model is a Python package, ``plw_model`` in ``dv/model``, that
predicts at transaction level what the block does: the candidate list of an
occasion, the soft bits each candidate reads, the decoder outcome bit for bit,
and the records, power decisions and LLR releases of the whole block. It is
written from the documents *Plaster-WUS interface specification* and
*Plaster-WUS decoder algorithm* alone. Where the two documents and the model
disagree, the documents decide.

You need Python 3.11 with NumPy, SciPy and py3gpp 0.6.0 (``make venv``
installs the pinned versions). Put ``dv/model`` on ``sys.path`` and import the
submodules you need::

   import sys
   sys.path.insert(0, "dv/model")
   from plw_model import config, candidates, fetch, scramble, polar, decoder, block

Bits are 0/1 NumPy integer arrays and soft values are NumPy integer arrays.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``config``
     - ``Config`` (mirrors ``plw_cfg_t``) with ``WakeCfg``, ``CoresetCfg``,
       ``SearchSpaceCfg``, ``ClassCfg``, ``FieldCfg`` and ``RntiCfg``;
       ``Command`` (mirrors ``plw_occ_cmd_t``); conversion to and from the
       register image (``to_registers``, ``from_registers``)
   * - ``candidates``
     - ``generate(cfg, cmd)`` gives an ``OccasionList`` with the command
       status, error code, raw and distinct counts, both scrambling
       initializations and every ``Candidate`` in raw order; ``y_value``
       and ``first_cce`` give the hashing alone
   * - ``fetch``
     - ``llr_addresses`` gives the (beat, lane) of every soft bit of a
       candidate in transmit order; ``read_candidate`` reads them from a
       buffer image; ``write_candidate`` places them
   * - ``scramble``
     - ``sequence(c_init, length)`` and ``descramble(llrs, c_init)``
   * - ``polar``
     - ``code_params``, ``rate_recover``, ``frozen_mask``, ``interleaver``,
       ``crc_attach`` and ``encode``
   * - ``decoder``
     - ``decode(llr, frozen, K, A, L, rntis)`` gives an ``Outcome``
       (``HIT``, ``CRC_FAIL`` or ``EARLY_STOP``, matched RNTI entry, metric,
       decoded bits in decode order, and every passing path and RNTI entry);
       ``schedule(frozen, L)`` gives the node decomposition and its counts;
       ``bit_plan(K, A)`` gives the CRC work of each decoded bit
   * - ``block``
     - ``Block``, the model of the whole block (see below)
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
       decoder of ``reference`` in C (``fastdec.c``), built with the system C
       compiler at ``-O2`` on first use and called through ctypes, for the
       statistical runs only; ``make test-stats`` checks it bit for bit
       against ``decoder`` and ``reference``

Sources of each function
------------------------

py3gpp is the independent implementation wherever it has the function. The
rest is implemented from the TS section named in the interface specification
because py3gpp 0.6.0 does not have it.

.. list-table::
   :header-rows: 1

   * - Function
     - Source
   * - CRC24C with the RNTI mask
     - py3gpp ``nrCRCEncode`` with its ``mask`` argument
   * - Polar transform and input interleaving
     - py3gpp ``nrPolarEncode`` (``iil=True``, ``nmax`` = log2 N), where no
       position is pre-frozen; the model's own transform otherwise, checked
       against py3gpp in the repetition case on every call
   * - Repetition rate matching
     - py3gpp ``nrRateMatchPolar``
   * - Reliability sequence, input interleaver pattern, sub-block interleaver
     - py3gpp ``helper`` tables and ``subblock_interleaving``
   * - Scrambling sequence
     - own Gold-sequence generator, checked against py3gpp ``nrPRBS``
   * - N selection, puncturing, shortening, pre-frozen set
     - TS 38.212 sections 5.3.1, 5.3.1.2 and 5.4.1 (py3gpp applies its
       frozen set without pre-freezing, so it fits only the repetition case)
   * - Search-space hashing
     - TS 38.213 section 10.1
   * - CCE-to-REG mapping and transmit order
     - TS 38.211 sections 7.3.2.2 and 7.3.2.5
   * - Candidate sizing, duplicate merging, command checks
     - the interface specification
   * - Fixed-point decoder
     - the decoder algorithm document

Block model
-----------

``Block`` is driven by APB writes and reads and by the LLR buffer image. It
keeps accepted commands and commit markers in its own queue until you call
``drain()``, which runs them in order as the block would with all the time it
needs. Set ``block.llr_buffer`` (a 1,024 × 16 ``int8`` array) before each push
because the model takes a copy of it at the push. ``Block(list_max=2)`` models
a build of ``plw_top`` with ``LIST_MAX`` = 2, whose commit check also refuses
list sizes above it; the default is 8. After a drain you read:

.. list-table::
   :header-rows: 1

   * - Attribute
     - Contents
   * - ``records``
     - ``Record`` objects (kind ``DCI`` or ``SUMMARY``, tag, eight 64-bit
       words) in ring order; ``ring_address(i)`` gives the slot address of
       record *i* since the last ring reset
   * - ``decisions``
     - power sideband decisions in order (wake, dormancy, dormancy valid,
       window tag, from hit)
   * - ``releases``
     - the tags of ``LLR_RELEASE`` in order
   * - ``trials``
     - every decode in issue order with its outcome

``apb_write`` returns the expected ``PSLVERR``. ``apb_read`` returns the
expected data and a mask of the bits the model predicts. Registers that follow
progress (``STATUS``, the ``OCC_DONE``, ``LLR_RELEASE`` and ``WAKE`` bits of
``INT_STATUS``, ``LLR_RELEASE``, ``QUEUE_STATUS``, ``RING_WR_PTR`` and the
counters) are predicted only while the model's queue is empty, and then for a
design that has finished everything drained so far. The ``RING_FULL`` and
``AXI_ERROR`` bits of ``INT_STATUS`` are left to the testbench. The model sees
no AXI response, so it predicts the ``AXI_ERROR`` register from what you tell
it: after ``axi_error_injected()`` the register is not predicted until
``axi_error_seen(index)`` reports the halt on the slot with pointer value
``index``. A ``CTRL`` write with ``AXI_ERROR_CLEAR`` then clears ``HALTED``,
after ``FLUSH``, ``COMMIT`` and ``ABORT`` of the same write, and ``INDEX`` is
not predicted after the clear because the specification does not say what it
holds then.

A few outcomes depend on how far the design has progressed when a write
arrives. For these you pass what the design did, and the model follows it
where its own state cannot decide:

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
     - ``abort_completed``, the number of the command's decodes whose
       outcome came before the abort (``None`` when the abort missed), and
       ``abort_issued``, the number issued before it

Where the model could decide and the design did otherwise, the case is noted
in ``block.mismatches``.

Readings of open points
-----------------------

The model takes these readings where the specification leaves a choice:

* ``STATUS.FIRST_TAG`` is the tag of the first command that leaves the queue
  after the commit took effect (or after reset), flushed commands included.
* A window that is already decided gives ``WINDOW`` to the wake-up
  candidates of a command once all its normal decodes have been issued, so an
  abort after that point leaves them ``WINDOW``. ``FOUND`` is given with the
  outcome of the wake hit and ``BUDGET`` with the outcome of the last try the
  budget allows.

Decoder figures
---------------

``make test-model`` prints the node decomposition of the worst trial (A = 140,
aggregation level 16, N = 512) at L = 8: 16 Rate-0, 11 Rate-1, 12 repetition
and 12 SPC nodes, 50 internal nodes and 119 list selections. The same target
times one decode at N = 512 and L = 8 and requires it to take less than one
second.

Decoder statistics
------------------

The module ``plw_model.stats`` holds the plain helper functions (floating-point
rate recovery for the reference decoder and Clopper-Pearson bounds) that the
statistical measurements use. The block error rate and false-detection
figures, with their trial counts and bounds, are given in the document
*Plaster-WUS decoder statistics*.

Self-checks
-----------

``make test-model`` runs ``dv/model/tests/run_checks.py``. It checks N
selection against hand-worked cases, the frozen set, the encoder and the CRC
against py3gpp, the interleaver property that every CRC bit follows all
payload bits it depends on (every K from 36 to 164), encode and decode at high
SNR for N = 128, 256 and 512 in all three modes and at L = 1, 2, 4 and 8,
agreement of the fixed-point decoder at L = 1 with the floating-point SC
decoder, agreement with the floating-point list decoder at high SNR, early
stop, the hashing against hand-worked values of TS 38.213 section 10.1, the
scrambling sequence against py3gpp ``nrPRBS``, the REG mapping against
hand-worked cases, a case where two list paths pass the CRC, the
false-detection rate with 8 CRC bits checked against L × 2^-8 (800 noise-only
decodes), a coarse BLER comparison at one point (fixed point at 5.5 dB
against floating point at 5.25 dB, A = 12, 300 trials each), and block
scenarios (records, commit order, queue overflow, flush, command errors,
abort, wake-up windows, and random configurations in which every DCI placed
in the LLR buffer must be found).

The comparison with the floating-point SC decoder skips trials in which an
internal value of the floating-point decoder exceeds 127 and trials with a
tie at a Rate-1 or SPC node (an input of zero, or two equal smallest
magnitudes at an SPC node with odd parity), because both decisions are then
equally good and the two decoders may take different ones.

The block scenarios check the model against the rules of the interface
specification as the model reads them. They do not check timing, which only
the RTL testbenches see.

Register header
~~~~~~~~~~~~~~~

``make test-model`` also runs ``dv/model/tests/check_header.py``, which checks
the hand-written register header ``sw/plw_regs.h``. It builds the expected
value of every name in the header from the model: register addresses from the
model's constants, the fields of the configuration registers and the command
words from where ``Config`` and ``Command`` place a field set to all ones, the
fields of the status registers from what the block model reads back with one
piece of its state set to all ones, ``CTRL.ABORT_TAG`` and ``CMD_PUSH.PUSH``
from the bits that reach an abort or a push, and every ``CFG_ERROR`` code from
a configuration that fails that one check. The model holds no field layout for
``AXI_ERROR``, for the two fields of ``CLK_CTRL`` or for the widths of the
``CFG_ERROR`` fields, so those come from the register table of the interface
specification, checked against the model's writable bits of ``CLK_CTRL`` and
its positions of the ``CFG_ERROR`` fields. The script also compares every named
field, register address and check code of the specification with the model.

It then writes a C program that includes the header and prints every expected
name (with each index of the address macros), compiles it with the system C
compiler (``-std=c99 -Wall -Wextra -Werror -pedantic``, ``CC`` to choose
another compiler) and compares the output with the model. A value that
differs, an expected name that the header lacks, a name of the header that the
model does not know and a header that does not compile all fail the target.
