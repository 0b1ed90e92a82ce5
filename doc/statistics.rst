Plaster-WUS decoder statistics
==============================

The statistical targets are measured on the fixed-point decoder of the
reference model, which implements the algorithm of the document *Plaster-WUS
decoder algorithm*. Because the list decoder test (``make test-list_dec``) and
the top-level tests match that model to the RTL bit for bit, the error rates
of the model are those of the design. The trial counts that these figures
need are far beyond the Python decoder (``plw_model.decoder``). The
measurements therefore run a compiled copy of the same algorithm, which the CI
check compares with the model bit for bit. You run the CI check and the full
measurement with the two targets below.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
     - Run time
   * - ``make test-stats``
     - The CI check. It tests the compiled decoders against the model, the
       wake-up block model with either decoder, false detections with 8 CRC
       bits checked, and the fixed-point block error rate at six points of
       measured curves.
     - 50 s with ``JOBS=2`` at load average 14 to 16
   * - ``make stats``
     - The full measurement, run outside CI, of the block error rate gap at
       L = 1, 2, 4 and 8 on aggregation levels 1, 2 and 16, false detections
       with the full CRC, and wake-up mode against full search. The report
       is written to ``build/stats/report.txt``.
     - 5,109 s with ``JOBS=3`` (15,304 s of job time, load average 15 to 20)
       without the aggregation level 16 points, and 1,753 s (5,249 s of job
       time, about 2,300 CPU seconds, load average 17 to 21) for those points
       and the CI reference points

You set the process count of both targets with ``JOBS``. The run times were
taken on a machine shared with other jobs and are upper bounds, and
``make stats`` was run with ``JOBS=3`` only. The script sums the run times of
all jobs and, since the aggregation level 16 run, their CPU time as well. The
CPU seconds given in this document for the earlier runs are such sums of job
run times, which include the time a job waits for a core on a loaded machine.
In the aggregation level 16 run the jobs took 5,249 s, while the worker
processes used about 2,300 CPU seconds as counted by the operating system.

You can pass further options to ``make stats`` in ``STATS_ARGS``:

* ``--trials`` sets the number of trials per sweep point in place of the
  configured 40,000.
* ``--noise-scale`` scales the noise-only decode counts.
* ``--windows`` sets the number of windows per wake-up Es/N0.
* ``--parts`` runs only some of ``ci``, ``bler`` (aggregation levels 1 and 2),
  ``al16``, ``wake`` and ``noise``.
* ``--seed`` sets the seed.

The script prints each point as it completes and writes each finished job to
``build/stats/results.jsonl``, which a new run starts afresh. It ends with
``N passed, N failed``, and a target counts as passed only when it is shown
at 95% confidence. If a run was cut short, you can still get its figures with
``--from-results``, which writes the report from that file alone.

Compiled decoders
-----------------

``dv/model/plw_model/fastdec.c`` contains two decoders. On first use,
``plw_model.fastdec`` builds the file with the system C compiler
(``cc -O2``) into ``build/fastdec`` and calls it through ``ctypes``. If you
want the build placed elsewhere, set ``PLW_FASTDEC_DIR``. Without a C
compiler, all statistics targets fail.

* ``FixedDecoder`` implements the fixed-point Fast-SSCL decoder step for
  step as the model does. It uses the same node decomposition, clipping,
  metric rules, selection order and CRC bookkeeping, including early stop and
  the reduced CRC option. It returns the outcome, list index, RNTI entry,
  metric, selection count and decoded bits.
* ``FloatDecoder`` implements the floating-point reference
  ``plw_model.reference.scl_decode`` in its exact mode. It is a bit-by-bit
  CA-SCL decoder with box-plus f and metric increments ln(1 + exp(∓λ)),
  without clipping, and it checks the CRC on the final list only.

``make test-stats`` decodes 1,920 trials with both the compiled and the model
fixed-point decoder. The two must give the same outcome and selection count
and, on a ``HIT``, the same list index, RNTI entry, metric and decoded bits.
The trials cover five codes at each list size:

.. list-table::
   :header-rows: 1

   * - Code
     - E, N, rate matching
   * - A = 12, aggregation level 1
     - 108, 128, puncturing
   * - A = 140, aggregation level 2
     - 216, 256, shortening
   * - A = 40, aggregation level 4
     - 432, 512, puncturing
   * - A = 24, aggregation level 8
     - 864, 512, repetition
   * - A = 140, aggregation level 16
     - 1,728, 512, repetition

Each code runs 96 trials per list size, spread from 1 dB below to 1 dB above
its 10% block error point, and one in six of them is noise only. The trials
alternate between four RNTI sets (the sent RNTI alone, the sent RNTI with
another one, another RNTI alone, and two RNTIs that differ in all 16 masked
bits), and one in three runs without early stop. 160 noise-only trials check
only 8 CRC bits. In the last run the trials gave 708 ``HIT``, 277
``CRC_FAIL`` and 935 ``EARLY_STOP`` outcomes (437 of them stopped before the
last bit). Across the schedules of the codes they used 164 Rate-0, 88
Rate-1, 172 repetition and 148 SPC nodes.

The same check also compares all transmissions of the batched channel with
the CRC, encoder, descrambler and rate recovery of the model. It compares 120
trials of the compiled floating-point decoder with ``scl_decode`` (same
outcome and bits, metric within 10^−9 relative), ten per list size on each of
A = 12 at aggregation level 1, A = 140 at aggregation level 2 and A = 140 at
aggregation level 16. For those trials the floating-point LLRs of the batched
channel are also compared with ``plw_model.stats.rate_recover_float``
(within 10^−12 relative). When the last partial copy was left out of the
batched floating-point repetition sum for one trial run, that comparison
reported all ten trials of A = 140 at aggregation level 16 and L = 1. When the
SPC metric rule of the compiled decoder was altered for one trial run, the
comparison reported mismatches at A = 12 and L = 8.

In ``make stats``, making and decoding a noise-only candidate takes about
9 µs at L = 1 (A = 12) and about 70 µs (A = 12) or 190 µs (A = 140) at
L = 8. The model decoder, by comparison, averaged 13 ms per trial over the
codes of the bit-exact check of ``make test-stats``.

Channel and soft bits
---------------------

The channel takes a random payload, attaches its CRC masked with one RNTI,
polar encodes and rate matches it as ``plw_model.polar`` does, scrambles it
with a fixed c_init and sends it over AWGN. The encoder is that of the model,
applied to whole batches as the GF(2) affine map that it is. Each code bit is
sent as a unit-amplitude symbol (bit 0 as +1) on one real dimension, which is
QPSK seen per bit. Es/N0 is given per QPSK symbol, and the noise variance per
dimension is therefore σ² = 10^(−Es/N0 / 10).

The demodulator produces the soft bit round(4y / σ), clipped to the 8-bit
buffer range of −128 to 127. The noise standard deviation is thus always 4
soft-bit units, and the soft bit is the exact channel LLR 2y / σ² scaled by
2σ. The soft bits are then descrambled, rate recovered and decoded exactly as
the model does for the block. A trial counts as a block error unless the
outcome is ``HIT`` with the sent bits. The soft bits of a noise-only candidate
are round(4n), with n of unit variance, clipped in the same way.

The floating-point reference decodes the same received values. It takes the
exact LLRs 2y / σ² without quantization, with shortened positions at +10^9.
The ``nrPolarDecode`` function of py3gpp 0.6.0 is not used as the reference,
because it is a successive-cancellation decoder without a list that decodes
with N = 2^nmax and no pre-freezing.

Block error rate
----------------

The smallest payload is measured at aggregation level 1, and the largest at
aggregation level 2, which is the smallest level that carries it. Both are
measured again at aggregation level 16, where E is more than three times N.
At that level rate recovery adds three or four copies of each code bit before
it clips the sum to the 8-bit range.

.. list-table::
   :header-rows: 1

   * - Payload
     - Aggregation level
     - K
     - E
     - N
     - Rate matching
   * - A = 12
     - 1
     - 36
     - 108
     - 128
     - puncturing
   * - A = 140
     - 2
     - 164
     - 216
     - 256
     - shortening
   * - A = 12
     - 16
     - 36
     - 1,728
     - 512
     - repetition
   * - A = 140
     - 16
     - 164
     - 1,728
     - 512
     - repetition

Each curve (one code, one list size, one decoder) has five points 0.25 dB
apart around 1%, with 40,000 transmissions per point. Both decoders decode
the same transmissions. The Es/N0 at 1% is taken from a maximum-likelihood
logistic fit over the five points, with logit(BLER) linear in Es/N0.

The 95% interval of the gap comes from a paired bootstrap with 4,000
replicates. Each replicate redraws the transmissions of each point, keeping
their fixed-point and floating-point outcomes together, refits both curves
and takes the difference. The interval is the 2.5% to 97.5% percentile
range.

The fit does not follow all curves within their counts. The deviance on 3
degrees of freedom reaches 16 to 18 for A = 140 at L = 4 on aggregation level
2, and 22 to 30 on aggregation level 16. The tables therefore also give a
range that assumes no curve shape. The bracket range of a curve lies where
the curves of the lower and upper 95% Clopper-Pearson bounds of its points
cross 1% (log-linear between the bracketing points). The bracket gap is the
widest difference between the two ranges. Two 95% ranges combined in this
way hold jointly with at least 90% confidence.

.. list-table:: Es/N0 at 1% BLER in dB, aggregation levels 1 and 2, ``make stats``, seed 1, 200,000 transmissions per curve
   :header-rows: 1

   * - Payload
     - L
     - Fixed point
     - Floating point
     - Gap
     - Gap, 95% bootstrap
     - Bracket gap
     - Target (gap within ±0.25 dB)
   * - A = 12
     - 1
     - 1.82
     - 1.76
     - +0.06
     - +0.045 to +0.075
     - −0.04 to +0.11
     - met
   * - A = 12
     - 2
     - 0.74
     - 0.69
     - +0.05
     - +0.030 to +0.059
     - −0.04 to +0.12
     - met
   * - A = 12
     - 4
     - 0.15
     - 0.10
     - +0.05
     - +0.034 to +0.060
     - −0.04 to +0.14
     - met
   * - A = 12
     - 8
     - −0.25
     - −0.30
     - +0.04
     - +0.032 to +0.055
     - −0.03 to +0.14
     - met
   * - A = 140
     - 1
     - 6.03
     - 5.98
     - +0.05
     - +0.037 to +0.061
     - −0.02 to +0.12
     - met
   * - A = 140
     - 2
     - 5.43
     - 5.39
     - +0.04
     - +0.026 to +0.046
     - −0.02 to +0.10
     - met
   * - A = 140
     - 4
     - 5.10
     - 5.06
     - +0.04
     - +0.031 to +0.051
     - −0.02 to +0.09
     - met
   * - A = 140
     - 8
     - 4.86
     - 4.83
     - +0.03
     - +0.021 to +0.036
     - −0.02 to +0.08
     - met

Both methods show each gap within 0.25 dB at 95% confidence. The
fixed-point decoder loses 0.03 to 0.06 dB. Decoding the 1.6 million
transmissions with both decoders took 2,325 CPU seconds of ``make stats``.
You can find the point counts, together with the transmissions that only one
decoder got wrong, in ``build/stats/report.txt``.

Aggregation level 16
~~~~~~~~~~~~~~~~~~~~

The repetition case is measured on the same channel and by the same method,
with seed 1. Its points draw from random streams whose key includes the
aggregation level, and they therefore share no noise with the lower levels.
Both payloads use N = 512. The first 192 buffer entries sum four copies, and
the other 320 sum three.

.. list-table:: Es/N0 at 1% BLER in dB, aggregation level 16, ``make stats``, seed 1, 200,000 transmissions per curve
   :header-rows: 1

   * - Payload
     - L
     - Fixed point
     - Floating point
     - Gap
     - Gap, 95% bootstrap
     - Bracket gap
     - Target (gap within ±0.25 dB)
   * - A = 12
     - 1
     - −10.93
     - −10.98
     - +0.06
     - +0.042 to +0.072
     - −0.03 to +0.13
     - met
   * - A = 12
     - 2
     - −11.85
     - −11.91
     - +0.06
     - +0.048 to +0.077
     - −0.03 to +0.17
     - met
   * - A = 12
     - 4
     - −12.47
     - −12.52
     - +0.05
     - +0.037 to +0.061
     - −0.02 to +0.13
     - met
   * - A = 12
     - 8
     - −12.85
     - −12.90
     - +0.05
     - +0.036 to +0.059
     - −0.05 to +0.12
     - met
   * - A = 140
     - 1
     - −4.69
     - −4.76
     - +0.07
     - +0.054 to +0.079
     - 0.00 to +0.11
     - met
   * - A = 140
     - 2
     - −5.33
     - −5.37
     - +0.04
     - +0.030 to +0.052
     - −0.02 to +0.09
     - met
   * - A = 140
     - 4
     - −5.71
     - −5.75
     - +0.05
     - +0.037 to +0.056
     - 0.00 to +0.08
     - met
   * - A = 140
     - 8
     - −5.95
     - −5.99
     - +0.04
     - +0.031 to +0.049
     - −0.01 to +0.08
     - met

Again both methods show each gap within 0.25 dB at 95% confidence. The
fixed-point decoder loses 0.04 to 0.07 dB, which is close to its loss at the
highest code rates. The widest bracket gap, +0.17 dB for A = 12 at L = 2,
still leaves 0.08 dB to the limit. The points were measured in a separate run,
together with the CI reference points, with this command:

.. code-block:: console

   make stats JOBS=3 STATS_ARGS="--parts al16,ci"

The run decoded 1.6 million transmissions with both decoders and made the
58,000 fixed-point decodes of the CI reference points. It took 1,753 s on
three processes at load average 17 to 21, with 5,249 s of job time and about
2,300 CPU seconds. Its CI reference points repeated the recorded counts of
the lower levels exactly.

False detections
----------------

On a noise-only candidate, a list decoder reports a false ``HIT`` with a
probability of about L × (number of RNTIs checked) × 2^−24, because each of
the L final paths passes a random 24-bit check with probability 2^−24. The
distributed check keeps a flagged path in the list without letting it win.
This prevents the list from refilling with paths that happen to pass. Each
run below decodes noise-only candidates with the full CRC and early stop.
Extra RNTIs are the first one plus multiples of 0x111. They differ in several
masked bits, and those bits are checked only at the end.

A bound counts as shown when the one-sided 95% Clopper-Pearson upper bound of
the rate is no higher than the law. At L = 8 with one RNTI and no false
detection, that takes 6.3 million decodes. A run is consistent with the law
when the lower end of its two-sided 95% interval is no higher than the law,
and it is above the law otherwise.

.. list-table:: False detections on noise-only candidates, 24 CRC bits, ``make stats``, seed 1
   :header-rows: 1

   * - Payload
     - L
     - RNTIs
     - Decodes
     - False detections
     - Rate, 95% interval
     - One-sided 95% upper bound
     - Law
     - Result
   * - A = 12
     - 8
     - 1
     - 40,000,000
     - 15
     - 3.75 × 10^−7 (2.10 × 10^−7 to 6.19 × 10^−7)
     - 5.77 × 10^−7
     - 4.77 × 10^−7
     - consistent, not shown
   * - A = 140
     - 8
     - 1
     - 7,700,000
     - 3
     - 3.90 × 10^−7 (8.03 × 10^−8 to 1.14 × 10^−6)
     - 1.01 × 10^−6
     - 4.77 × 10^−7
     - consistent, not shown
   * - A = 12
     - 1
     - 1
     - 60,000,000
     - 3
     - 5.00 × 10^−8 (1.03 × 10^−8 to 1.46 × 10^−7)
     - 1.29 × 10^−7
     - 5.96 × 10^−8
     - consistent, not shown
   * - A = 12
     - 2
     - 1
     - 40,000,000
     - 1
     - 2.50 × 10^−8 (6.33 × 10^−10 to 1.39 × 10^−7)
     - 1.186 × 10^−7
     - 1.192 × 10^−7
     - shown
   * - A = 12
     - 4
     - 1
     - 30,000,000
     - 4
     - 1.33 × 10^−7 (3.63 × 10^−8 to 3.41 × 10^−7)
     - 3.05 × 10^−7
     - 2.38 × 10^−7
     - consistent, not shown
   * - A = 12
     - 8
     - 2
     - 20,000,000
     - 12
     - 6.00 × 10^−7 (3.10 × 10^−7 to 1.05 × 10^−6)
     - 9.72 × 10^−7
     - 9.54 × 10^−7
     - consistent, not shown
   * - A = 12
     - 8
     - 8
     - 8,000,000
     - 31
     - 3.88 × 10^−6 (2.63 × 10^−6 to 5.50 × 10^−6)
     - 5.23 × 10^−6
     - 3.81 × 10^−6
     - consistent, not shown

No run is above the law. The measured rates are 0.21 to 1.02 times
L × (number of RNTIs) × 2^−24, and the lower end of each interval lies below
that value. The rate therefore scales with the list size and with the number
of RNTIs as the law says. Only the L = 2 run shows its bound, with one false
detection in 40 million decodes.

The L = 8 target with one RNTI is not shown. Its rate is 3.75 × 10^−7 for
A = 12 (15 false detections in 40 million decodes) and 3.9 × 10^−7 for
A = 140 (3 in 7.7 million). These are 0.79 and 0.82 of the bound, and the
upper bounds stay above it. The planned 6.3 million decodes show the bound
only when no false detection is seen at all, and a decoder that runs at 0.8
of the bound does that in about 9% of runs. At that rate the upper bound
falls below the law after about 1.1 × 10^8 decodes, which take about 3.5 CPU
hours at A = 12 on this machine. With eight RNTIs the point estimate is 1.02
of the law, within its interval of 0.69 to 1.44. The noise-only runs took
11,835 CPU seconds of ``make stats``.

A second run of that point was fixed before it started, with seed 2 and
2.4 × 10^8 decodes at A = 12 with one RNTI. Its result is not pooled with the
run above. You start it with this command:

.. code-block:: console

   make stats JOBS=3 STATS_ARGS="--parts noise --noise-run 12,1,8,1,240000000 --seed 2"

.. list-table:: False detections at L = 8, one RNTI, fixed run, ``make stats``, seed 2
   :header-rows: 1

   * - Payload
     - Decodes
     - False detections
     - Rate, 95% interval
     - One-sided 95% upper bound
     - Law
     - Result
   * - A = 12
     - 240,000,000
     - 114
     - 4.75 × 10^−7 (3.92 × 10^−7 to 5.71 × 10^−7)
     - 5.55 × 10^−7
     - 4.77 × 10^−7
     - consistent, not shown

The run took 6,511 s on three processes (19,506 CPU seconds). Its rate is
1.00 of the law. The 0.79 of the first run was therefore low by chance, and
more decodes will not move the upper bound below the law. The target stays a
listed miss with this figure. Note that L × 2^−24 is the rate of L
independent random 24-bit checks. A list decoder whose final paths behave as
random words therefore sits at the law rather than under it.

The CI check tests the same law with only CRC bits 0 to 7 checked. It uses
the ``crc_bits`` argument of ``plw_model.decoder.decode`` (a measurement
option whose default is the full check) and the same option of the compiled
decoder. The bound is then L × 2^−8. The check fails when no false detection
is seen or when the lower 95% bound of the measured rate is above the bound.
In this mode, a decoder that pruned failing paths and refilled the list would
pass nearly all noise-only candidates.

Wake-up
-------

The wake-up run uses the configuration of the top-level wake-up cases.
Search space set 0 is a common format 2_6 set with 2, 2 and 1 candidates at
aggregation levels 2, 4 and 8, payload A = 24, list size 2 and a wake-up
budget of 2. Each window has one wake-up occasion. Its 2_6 DCI with the
PS-RNTI always sits on aggregation level 4, m = 1 (E = 432, N = 512), which
is the fourth candidate in configured order. All soft bits of the CORESET
carry AWGN as described above, and the other candidates carry noise only.

Two block models (``plw_model.block``) receive the same LLR images. One has
wake-up handling enabled, and the other has ``WAKE_CTRL.ENABLE`` clear and
decodes all candidates (full search). Both run the occasion, history and
budget logic of the model, with the decoder replaced by the compiled one,
which gives the same outcome, metric, RNTI entry and bits (see Compiled
decoders). ``make test-stats`` runs 30 windows at −5.5 dB both ways and
requires the same misses and decodes in each window.

A window counts as missed unless the PS-RNTI hit with the sent payload is
found on the candidate of the DCI. In wake-up mode that hit must also give
the decision of the window. Because both modes see the same noise, the two
miss counts are compared with the exact two-sided McNemar test at 5%, on the
windows that only one mode missed. Decodes per occasion are counted in
wake-up mode, and their upper bound is the mean plus 1.645 standard errors.
The windows run in chunks of 1,000. Each chunk starts with an empty history
and pays once for learning the placement.

At Es/N0 = −4.6 dB full search misses about 1% of the DCIs, and −5.5 dB is
the lower point.

.. list-table:: Wake-up against full search, ``make stats``, seed 1, 20,000 windows per Es/N0
   :header-rows: 1

   * - Es/N0
     - Full search misses
     - Wake-up misses
     - Missed by one mode only
     - McNemar p
     - Decodes per occasion (95% upper bound)
     - Target
   * - −4.6 dB
     - 204 (1.02%, 0.89% to 1.17%)
     - 204 (1.02%, 0.89% to 1.17%)
     - 0 and 0
     - 1.0
     - 1.0135 (1.0152)
     - met
   * - −5.5 dB
     - 1,401 (7.01%, 6.66% to 7.37%)
     - 1,401 (7.01%, 6.66% to 7.37%)
     - 0 and 0
     - 1.0
     - 1.0867 (1.0910)
     - met

The ranges are two-sided 95% Clopper-Pearson intervals. At both points,
wake-up mode missed the same windows as full search, and in neither mode was
a window decided by a wrong or misplaced hit. This is expected here. The
decoder is deterministic, and once the history holds the placement, wake-up
mode always decodes the candidate of the DCI first, on the same soft bits as
full search. A missed window costs the budget of two decodes. The window
after it is not budget-limited but still finds the DCI with its first
decode, and the mean therefore stays near 1 + 0.07 even at −5.5 dB. Full
search decodes all five candidates of each occasion. The two points took
1,133 CPU seconds of ``make stats``.

You can run a shorter version on the RTL with
``make test-top-wake_steady_noisy``. It runs 16 windows of the same
configuration and placement with AWGN made in the same way, 14 at −4.6 dB and
two at −8.0 dB. The model predicts three missed windows (the two at −8.0 dB
and one at −4.6 dB). Each of them tries the budget of two candidates and ends
with the default decision, and the window after each miss finds the DCI again
with its first decode. The testbench compares all records with the model,
including the summary of each occasion with its decode count and
dispositions, and it also compares all decisions and all LLR releases.
``make test-top-wake_steady_noisy`` passes with 209 checks. The case does
not check the mean decodes per occasion against 1.3, because its deliberate
misses raise the mean to 23 decodes in 16 occasions. The noiseless ``make test-top-wake_steady`` measures that mean in
the RTL.

Results
-------

.. list-table:: Statistical targets, ``make stats``, seed 1
   :header-rows: 1

   * - Target
     - Measured
     - Result
   * - fixed point within 0.25 dB of floating point at 1% BLER, A = 12 and
       A = 140, L = 1 to 8
     - gaps of +0.03 to +0.06 dB, all 95% bootstrap intervals within
       +0.021 to +0.075 dB, all bracket gaps within −0.04 to +0.14 dB
     - met, shown at 95%
   * - the same at aggregation level 16 (repetition)
     - gaps of +0.04 to +0.07 dB, all 95% bootstrap intervals within
       +0.030 to +0.079 dB, all bracket gaps within −0.05 to +0.17 dB
     - met, shown at 95%
   * - false detections no higher than L × (number of RNTIs) × 2^−24
     - 3.75 × 10^−7 (A = 12) and 3.9 × 10^−7 (A = 140) at L = 8 with one
       RNTI, against 4.77 × 10^−7, with upper bounds 5.77 × 10^−7 and
       1.01 × 10^−6. No run of any L or RNTI count is significantly above
       its law.
     - not shown at 95%, consistent with the law
   * - wake-up mode at most 1.3 decodes per occasion, miss rate within
       statistical error of full search
     - 1.0135 decodes per occasion (upper bound 1.0152) at −4.6 dB and 1.0867
       (1.0910) at −5.5 dB, the same windows missed as full search
       (McNemar p = 1.0 at both)
     - met

The fixed run with seed 2 (see False detections) measured the rate at L = 8
at the law itself, and more decodes will therefore not show the bound.

CI check
--------

``make test-stats`` runs twelve checks with a fixed seed. Its block error
rate points were measured by ``make stats`` with another seed, as the CI
reference points of that target. At a point where the rate must be high, the
check fails when fewer errors are seen than the 0.1% quantile of a binomial
at the lower 95% bound of the measured rate. At a point where the rate must
be low, the check fails when more errors are seen than the 99.9% quantile at
the upper bound.

.. list-table:: ``make test-stats``, seed 7321
   :header-rows: 1

   * - Check
     - Trials
     - Result
     - Limit
   * - compiled fixed-point decoder against the model
     - 1,920
     - 0 mismatches
     - none, and all outcomes and node types seen
   * - compiled floating-point decoder against the model
     - 120
     - 0 mismatches
     - none
   * - wake-up block model, compiled decoder against model decoder, −5.5 dB
     - 30 windows
     - 35 and 150 decodes, 2 misses in each mode, the same with either decoder
     - identical windows, at least one miss
   * - false detections, A = 12, L = 8, 8 CRC bits
     - 20,000
     - 463
     - lower 95% bound at most 3.12%
   * - false detections, A = 140, L = 8, 8 CRC bits
     - 10,000
     - 282
     - lower 95% bound at most 3.12%
   * - false detections, A = 12, L = 2, 8 CRC bits
     - 20,000
     - 140
     - lower 95% bound at most 0.78%
   * - BLER high, A = 12, L = 8, −1.5 dB
     - 3,000
     - 298
     - at least 254 (measured 654 of 6,000)
   * - BLER low, A = 12, L = 8, +0.5 dB
     - 12,000
     - 14
     - at most 40 (measured 34 of 24,000)
   * - BLER high, A = 140, L = 8, +4.0 dB
     - 2,000
     - 325
     - at least 236 (measured 610 of 4,000)
   * - BLER low, A = 140, L = 8, +5.5 dB
     - 6,000
     - 1
     - at most 17 (measured 7 of 12,000)
   * - BLER high, A = 140, aggregation level 16, L = 8, −6.5 dB
     - 2,000
     - 179
     - at least 98 (measured 294 of 4,000)
   * - BLER low, A = 140, aggregation level 16, L = 8, −5.5 dB
     - 6,000
     - 5
     - at most 20 (measured 10 of 12,000)

All twelve checks pass. With 8 CRC bits the measured false-detection rates are
0.74 to 0.90 of the bound. The run is deterministic for a given seed,
whatever value you give ``JOBS``.
