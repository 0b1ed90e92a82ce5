Plaster-WUS decoder statistics
==============================

The statistical targets are measured on the fixed-point decoder of the
reference model, the algorithm of the document *Plaster-WUS decoder
algorithm*. The list decoder's own test (``make test-list_dec``) and the
top-level tests tie that model to the RTL bit for bit, so its error rates are
those of the design. The trial counts these figures need are far beyond the
Python decoder (``plw_model.decoder``), so the measurements run a compiled
copy of the same algorithm that the CI check compares with the model bit for
bit.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
     - Run time
   * - ``make test-stats``
     - the CI check: the compiled decoders against the model, the wake-up
       block model with either decoder, false detections with 8 CRC bits
       checked, and the fixed-point block error rate at six points of
       measured curves
     - 50 s with ``JOBS=2`` at load average 14 to 16
   * - ``make stats``
     - the full measurement outside CI: block error rate gap at L = 1, 2, 4
       and 8 on aggregation levels 1, 2 and 16, false detections with the
       full CRC, and wake-up mode against full search, written to
       ``build/stats/report.txt``
     - 5,109 s with ``JOBS=3`` (15,304 s of job time, load average 15 to 20)
       without the aggregation level 16 points, and 1,753 s (5,249 s of job
       time, about 2,300 CPU seconds, load average 17 to 21) for those points
       and the CI reference points

Both take the process count from ``JOBS``. The run times were taken on a
machine shared with other jobs and are upper bounds. ``make stats`` was run
with ``JOBS=3`` only. The script adds up the run time of every job and, since
the aggregation level 16 run, its CPU time as well. The CPU seconds that this
document gives for the earlier runs are such sums of job run times, which
include the time a job waits for a core on a loaded machine. In the
aggregation level 16 run the jobs took 5,249 s, while the worker processes
used about 2,300 CPU seconds by the operating system's count. ``make stats``
takes further options in ``STATS_ARGS``: ``--trials`` per sweep point in
place of the configured 40,000, ``--noise-scale`` for the noise-only decode
counts, ``--windows`` per wake-up Es/N0, ``--parts`` to run only some of
``ci``, ``bler`` (aggregation levels 1 and 2), ``al16``, ``wake`` and
``noise``, and ``--seed``. It prints every point as it completes, writes
every finished job to ``build/stats/results.jsonl`` (a new run starts the
file afresh), and ends with ``N passed, N failed``, where a target counts as
passed only when it is shown at 95% confidence. With ``--from-results`` it
writes the report from that file alone, which is how you get figures from a
run that was cut short.

Compiled decoders
-----------------

``dv/model/plw_model/fastdec.c`` holds two decoders, and
``plw_model.fastdec`` builds it with the system C compiler (``cc -O2``) into
``build/fastdec`` on first use and calls it through ``ctypes``. Set
``PLW_FASTDEC_DIR`` to build elsewhere. Without a C compiler every
statistics target fails.

* ``FixedDecoder`` implements the fixed-point Fast-SSCL decoder step for
  step as the model does: the same node decomposition, clipping, metric
  rules, selection order and CRC bookkeeping, with early stop and the
  reduced CRC option. It returns the outcome, list index, RNTI entry, metric,
  selection count and decoded bits.
* ``FloatDecoder`` is the floating-point reference of
  ``plw_model.reference.scl_decode`` in its exact mode: a bit-by-bit CA-SCL
  decoder with box-plus f, metric increments ln(1 + exp(∓λ)), no clipping,
  and the CRC checked on the final list only.

``make test-stats`` decodes 1,920 trials with the compiled and the model
fixed-point decoder and requires the same outcome, selection count and, on a
``HIT``, list index, RNTI entry, metric and decoded bits. The trials cover
five codes and every list size:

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

Each code runs 96 trials per list size, from 1 dB below to 1 dB above its
10% block error point, one in six of them noise only. They alternate
between four RNTI sets (the sent RNTI alone, the sent RNTI with another one,
another RNTI alone, and two RNTIs that differ in all 16 masked bits), and
one in three runs without early stop. 160 noise-only trials check 8 CRC
bits only. In the last run the trials gave 708 ``HIT``, 277 ``CRC_FAIL`` and
935 ``EARLY_STOP`` outcomes (437 of them stopped before the last bit) and
used 164 Rate-0, 88 Rate-1, 172 repetition and 148 SPC nodes across the
codes' schedules. The same check also compares every transmission of the
batched channel with the model's own CRC, encoder, descrambler and rate
recovery, and 120 trials of the compiled floating-point decoder with
``scl_decode`` (same outcome and bits, metric within 10^−9 relative), ten per
list size on each of A = 12 at aggregation level 1, A = 140 at aggregation
level 2 and A = 140 at aggregation level 16. For those trials the
floating-point LLRs of the batched channel are also compared with
``plw_model.stats.rate_recover_float`` (within 10^−12 relative). When the
last partial copy was left out of the batched floating-point repetition sum
for one trial run, that comparison reported all ten trials of A = 140 at
aggregation level 16 and L = 1. When the SPC metric rule of the compiled
decoder was altered for one trial run, the comparison reported mismatches at
A = 12 and L = 8.

In ``make stats`` a noise-only candidate, made and decoded, takes about 9 µs
at L = 1 (A = 12) and about 70 µs (A = 12) or 190 µs (A = 140) at L = 8. The
model decoder averaged 13 ms per trial over the codes of the bit-exact
check.

Channel and soft bits
---------------------

A random payload is given its CRC masked with one RNTI, polar encoded and
rate matched as ``plw_model.polar`` does it, scrambled with a fixed c_init
and sent over AWGN. The encoder is the model's own, applied to whole batches
as the GF(2) affine map it is. Every code bit is a unit-amplitude symbol
(bit 0 as +1) on one real dimension, which is QPSK seen per bit. Es/N0 is
given per QPSK symbol, so the noise has variance σ² = 10^(−Es/N0 / 10) per
dimension.

The demodulator's soft bit is round(4y / σ), clipped to the 8-bit buffer
range of −128 to 127, so the noise standard deviation is always 4 soft-bit
units. This is the exact channel LLR 2y / σ² scaled by 2σ. The soft bits are
then descrambled, rate recovered and decoded exactly as the model does for
the block, and a trial counts as a block error unless the outcome is ``HIT``
with the sent bits. The soft bits of a noise-only candidate are round(4n)
with n of unit variance, clipped the same way.

The floating-point reference decodes the same received values. It takes the
exact LLRs 2y / σ², unquantized, with shortened positions at +10^9. The
``nrPolarDecode`` function of py3gpp 0.6.0 is not used as the reference,
because it is a successive-cancellation decoder without a list that decodes
with N = 2^nmax and no pre-freezing.

Block error rate
----------------

The smallest payload is measured at aggregation level 1 and the largest at
aggregation level 2, the smallest level that carries it. Both are measured
again at aggregation level 16, where E is more than three times N, so rate
recovery adds three or four copies of every code bit before it clips the sum
to the 8-bit range:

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
apart around 1%, with 40,000 transmissions per point, and both decoders
decode the same transmissions. The Es/N0 at 1% comes from a
maximum-likelihood logistic fit, logit(BLER) linear in Es/N0, over the five
points. The 95% interval of the gap comes from a paired bootstrap: each of
4,000 replicates redraws the transmissions of every point with their
fixed-point and floating-point outcomes kept together, refits both curves,
and takes the difference. The interval is the 2.5% to 97.5% percentile
range. The fit does not follow every curve within its counts (the deviance
on 3 degrees of freedom reaches 16 to 18 for A = 140 at L = 4 on aggregation
level 2, and 22 to 30 on aggregation level 16), so the tables also give a
range that assumes no curve shape. The bracket range of each
curve is where the curves of the lower and upper 95% Clopper-Pearson bounds
of the points cross 1% (log-linear between the bracketing points), and the
bracket gap is the widest difference between the two ranges. Two 95% ranges
combined this way hold jointly with at least 90% confidence.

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

Every gap is shown within 0.25 dB at 95% confidence by both methods. The
fixed-point decoder loses 0.03 to 0.06 dB. The 1.6 million transmissions,
each decoded by both decoders, took 2,325 CPU seconds of ``make stats``.
The point counts, with the transmissions that only one decoder got wrong,
are in ``build/stats/report.txt``.

Aggregation level 16
~~~~~~~~~~~~~~~~~~~~

The repetition case is measured on the same channel and by the same method,
with seed 1. Its points draw from random streams that include the
aggregation level in their key, so they share no noise with the lower
levels. Both payloads use N = 512, and the first 192 buffer entries sum four
copies and the other 320 sum three.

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

Every gap is shown within 0.25 dB at 95% confidence by both methods. The
fixed-point decoder loses 0.04 to 0.07 dB, close to its loss at the highest
code rates. The widest bracket gap, +0.17 dB for A = 12 at L = 2, still
leaves 0.08 dB to the limit. The points were measured in a run of their own,
together with the CI reference points:

.. code-block:: console

   make stats JOBS=3 STATS_ARGS="--parts al16,ci"

The run, 1.6 million transmissions decoded by both decoders and the 58,000
fixed-point decodes of the CI reference points, took 1,753 s on three
processes at load average 17 to 21, with 5,249 s of job time and about 2,300
CPU seconds. The CI reference points of that run repeated the recorded
counts of the lower levels exactly.

False detections
----------------

On a noise-only candidate a list decoder reports a false ``HIT`` with a
probability of about L × (number of RNTIs checked) × 2^−24, because each of
the L final paths passes a random 24-bit check with probability 2^−24. The
distributed check keeps a flagged path in the list without letting it win,
so the list cannot refill with paths that happen to pass. Each run below
decodes noise-only candidates with the full CRC and early stop. Extra RNTIs
are the first one plus multiples of 0x111, so they differ in several masked
bits and those bits are checked only at the end.

A bound is shown when the one-sided 95% Clopper-Pearson upper bound of the
rate is no higher than the law. With no false detection that takes
6.3 million decodes at L = 8 and one RNTI. A run is consistent with the law
when the lower end of its two-sided 95% interval is no higher than the law,
and above it otherwise.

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

No run is above the law. Every measured rate is 0.21 to 1.02 times
L × (number of RNTIs) × 2^−24, and the lower end of every interval lies
below it, so the scaling with the list size and with the number of RNTIs follows
the law. Only the L = 2 run shows its bound, with one false detection in
40 million decodes.

The L = 8 target with one RNTI is not shown. Its rate is 3.75 × 10^−7 for
A = 12 (15 false detections in 40 million decodes) and 3.9 × 10^−7 for
A = 140 (3 in 7.7 million), 0.79 and 0.82 of the bound, so the upper bounds
stay above it. The 6.3 million decodes of the plan show the bound only when
no false detection is seen at all, which a decoder that runs at 0.8 of the
bound does in about 9% of runs. At that rate the upper bound falls below the
law after about 1.1 × 10^8 decodes, about 3.5 CPU hours at A = 12 on this
machine. With eight RNTIs the point estimate is 1.02 of the law, within its
interval of 0.69 to 1.44. The noise-only runs took 11,835 CPU seconds of
``make stats``.

A second run of that point was fixed before it started: seed 2, 2.4 × 10^8
decodes at A = 12 with one RNTI, not pooled with the run above. It is run
with this command:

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
1.00 of the law, so the first run's 0.79 was low by chance, and more decodes
will not move the upper bound below the law. The target stays a listed miss
with this figure. Note that L × 2^−24 is the rate of L independent random
24-bit checks, so a list decoder whose final paths behave as random words
sits at the law rather than under it.

The CI check tests the same law with only CRC bits 0 to 7 checked, through
the ``crc_bits`` argument of ``plw_model.decoder.decode`` (a measurement
option whose default is the full check) and the same option of the compiled
decoder. The bound is then L × 2^−8, and it fails when no false detection is
seen or when the lower 95% bound of the measured rate is above the bound. A
decoder that pruned failing paths and refilled the list would pass nearly
every noise-only candidate in this mode.

Wake-up
-------

The wake-up run uses the configuration of the top-level wake-up cases:
search space set 0 is a common format 2_6 set with 2, 2 and 1 candidates at
aggregation levels 2, 4 and 8, payload A = 24, list size 2 and a wake-up
budget of 2. Every window has one wake-up occasion, and its 2_6 DCI with the
PS-RNTI always sits on aggregation level 4, m = 1 (E = 432, N = 512), the
fourth candidate in configured order. Every soft bit of the CORESET carries
AWGN as described above, and the other candidates carry noise only.

Two block models (``plw_model.block``) get the same LLR images: one with
wake-up handling enabled, and one with ``WAKE_CTRL.ENABLE`` clear, which
decodes every candidate (full search). Both run the model's own occasion,
history and budget logic, with the decoder replaced by the compiled one,
which gives the same outcome, metric, RNTI entry and bits (see Compiled
decoders). ``make test-stats`` runs 30 windows at −5.5 dB both ways and
requires the same misses and decodes in every window. A window is missed
unless the PS-RNTI hit on the DCI's candidate with the sent payload is
found, and in wake-up mode it must also give the window's decision. Because
both modes see the same noise, the two miss
counts are compared with the exact two-sided McNemar test on the windows
that only one mode missed, at 5%. Decodes per occasion are counted in
wake-up mode, and the upper bound is the mean plus 1.645 standard errors.
The windows run in chunks of 1,000, each starting with an empty history, so
every chunk pays once for learning the placement.

Es/N0 = −4.6 dB is where full search misses about 1% of the DCIs, and
−5.5 dB is the lower point.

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

The ranges are two-sided 95% Clopper-Pearson intervals. Wake-up mode
missed exactly the windows that full search missed, at both points, and no
window was decided by a wrong or misplaced hit in either mode. That is
expected here, because the decoder is deterministic and, once the history
holds the placement, wake-up mode always decodes the DCI's candidate first,
on the same soft bits as full search. A missed window costs the budget of two
decodes, and the window after it is not budget-limited but still finds the
DCI with its first decode, so the mean stays near 1 + 0.07 even at −5.5 dB.
Full search decodes all five candidates of every occasion. The two points
took 1,133 CPU seconds of ``make stats``.

``make test-top-wake_steady_noisy`` runs a shorter version on the RTL: 16
windows of the same configuration and placement with AWGN made the same
way, 14 at −4.6 dB and two at −8.0 dB. In the model's prediction three
windows are missed (the two at −8.0 dB and one at −4.6 dB), each of them
tries the budget of two candidates and ends with the default decision, and
the window after each miss finds the DCI again with its first decode. The
testbench compares every record, including each occasion's summary with its
decode count and dispositions, every decision and every LLR release with the
model. It passes (200 checks). The case does not check the mean decodes per
occasion against 1.3, because its deliberate misses raise it to 23 decodes
in 16 occasions. The noiseless ``make test-top-wake_steady`` measures that
mean in the RTL.

Results
-------

.. list-table:: Statistical targets, ``make stats``, seed 1
   :header-rows: 1

   * - Target
     - Measured
     - Result
   * - fixed point within 0.25 dB of floating point at 1% BLER, A = 12 and
       A = 140, L = 1 to 8
     - gaps of +0.03 to +0.06 dB, every 95% bootstrap interval within
       +0.021 to +0.075 dB, every bracket gap within −0.04 to +0.14 dB
     - met, shown at 95%
   * - the same at aggregation level 16 (repetition)
     - gaps of +0.04 to +0.07 dB, every 95% bootstrap interval within
       +0.030 to +0.079 dB, every bracket gap within −0.05 to +0.17 dB
     - met, shown at 95%
   * - false detections no higher than L × (number of RNTIs) × 2^−24
     - L = 8, one RNTI: 3.75 × 10^−7 (A = 12) and 3.9 × 10^−7 (A = 140)
       against 4.77 × 10^−7, upper bounds 5.77 × 10^−7 and 1.01 × 10^−6. No
       run of any L or RNTI count significantly above its law
     - not shown at 95%, consistent with the law
   * - wake-up mode at most 1.3 decodes per occasion, miss rate within
       statistical error of full search
     - 1.0135 decodes per occasion (upper bound 1.0152) at −4.6 dB and 1.0867
       (1.0910) at −5.5 dB, the same windows missed as full search
       (McNemar p = 1.0 at both)
     - met

The false-detection bound at L = 8 needs about 10^8 noise-only decodes at a
rate close to the law.

CI check
--------

``make test-stats`` runs twelve checks with a fixed seed. The block error rate
points were measured by ``make stats`` with another seed (its CI reference
points). At a point where the rate must be high, the check fails when fewer
errors are seen than the 0.1% quantile of a binomial at the lower 95% bound
of the measured rate. At a point where it must be low, it fails when more are
seen than the 99.9% quantile at the upper bound.

.. list-table:: ``make test-stats``, seed 7321
   :header-rows: 1

   * - Check
     - Trials
     - Result
     - Limit
   * - compiled fixed-point decoder against the model
     - 1,920
     - 0 mismatches
     - none, and every outcome and node type seen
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
whatever ``JOBS`` is.
