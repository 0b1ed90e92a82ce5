Plaster-WUS decoder statistics
==============================

The statistical targets of the decoder are measured on the fixed-point
decoder of the reference model (``plw_model.decoder``). Because the list
decoder's own test (``make test-list_dec``) ties that model to the RTL bit for
bit, its error rates are those of the design. Two make targets run the
measurements:

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
     - Run time
   * - ``make test-stats``
     - the CI check: false detections with 8 CRC bits checked, and a
       fixed-point block error rate at two points of a measured curve
     - 36 s and 64 s in two runs (111 CPU seconds) with ``JOBS=8``
   * - ``make stats``
     - the full measurement outside CI: block error rate of the fixed-point
       and floating-point decoders at L = 1, 2, 4 and 8, and false detections
       with the full CRC, written to ``build/stats/report.txt``
     - 2,026 s (50.5 CPU minutes) with ``JOBS=8`` and ``--trials 1500``

Both take the process count from ``JOBS``. The run times above were taken on
a machine shared with other jobs (load average 10 during ``make test-stats``
and 22 to 38 during ``make stats``) and are upper bounds. ``make stats`` takes
further options in ``STATS_ARGS`` (``--trials`` per sweep point,
``--noise-trials`` per payload, ``--ci-scale`` for the CI reference points,
``--seed``). It
prints every point as it completes and ends with ``N passed, N failed``,
where a target counts as passed only when it is shown at 95% confidence.

Channel and soft bits
---------------------

A random payload is given its CRC masked with one RNTI, polar encoded and
rate matched through ``plw_model.polar``, scrambled with a fixed c_init and
sent over AWGN. Every code bit is a unit-amplitude symbol (bit 0 as +1) on
one real dimension, which is QPSK seen per bit. Es/N0 is given per QPSK
symbol, so the noise has variance σ² = 10^(−Es/N0 / 10) per dimension.

The demodulator's soft bit is round(4y / σ), clipped to the 8-bit buffer
range of −128 to 127, so the noise standard deviation is always 4 soft-bit
units. This is the exact channel LLR 2y / σ² scaled by 2σ. The soft bits are
then descrambled, rate recovered and decoded exactly as the model does for
the block, and a trial counts as a block error unless the outcome is ``HIT``
with the sent bits.

The floating-point reference decodes the same received values. It takes the
exact LLRs 2y / σ², unquantized, with shortened positions at +10^9, and
decodes them with ``plw_model.reference.scl_decode`` in its box-plus mode. This
is a plain bit-by-bit CA-SCL decoder at the same list size with no clipping,
no special nodes and the CRC checked only at the end. The ``nrPolarDecode``
function of py3gpp 0.6.0 was not used, because it is a successive-cancellation
decoder without a list that decodes with N = 2^nmax and no pre-freezing.

The smallest payload (A = 12) is measured at aggregation level 1 (E = 108,
N = 128, puncturing) and the largest (A = 140) at aggregation level 2 (E = 216,
N = 256, shortening), the smallest level that carries it. Both decoders
decode the same transmissions at every point.

Block error rate
----------------

Each curve has six points 0.25 dB apart around 1%, with 1,500 transmissions
per point, so every row of the table below rests on 9,000 transmissions
decoded by both decoders. The Es/N0 at 1% is found by log-linear interpolation
between the two points that bracket it. The range in parentheses is where the
curves of the lower and upper 95% Clopper-Pearson bounds of the points cross
1%, and the gap range combines the fixed-point range with the floating-point
one (the widest difference). A gap is shown only when the whole range is at
most 0.25 dB.

.. list-table:: Es/N0 at 1% BLER in dB, ``make stats STATS_ARGS="--trials 1500"``, seed 1
   :header-rows: 1

   * - Payload
     - L
     - Fixed point
     - Floating point
     - Gap
     - Target (gap at most 0.25 dB)
   * - A = 12
     - 1
     - 2.00 (1.52 to above 2.25)
     - 1.75 (1.46 to above 2.25)
     - +0.25 (range open)
     - met by the estimate, not shown
   * - A = 12
     - 2
     - 0.73 (0.57 to 0.98)
     - 0.68 (0.53 to 0.87)
     - +0.05 (−0.30 to +0.45)
     - met by the estimate, not shown
   * - A = 12
     - 4
     - 0.17 (0.02 to 0.52)
     - 0.12 (−0.02 to 0.52)
     - +0.05 (−0.50 to +0.54)
     - met by the estimate, not shown
   * - A = 12
     - 8
     - −0.27 (−0.40 to above 0.25)
     - −0.29 (−0.41 to above 0.25)
     - +0.02 (range open)
     - met by the estimate, not shown
   * - A = 140
     - 1
     - 6.00 (5.84 to 6.27)
     - 5.95 (5.77 to 6.34)
     - +0.05 (−0.50 to +0.50)
     - met by the estimate, not shown
   * - A = 140
     - 2
     - 5.38 (5.27 to 5.55)
     - 5.28 (5.18 to 5.43)
     - +0.10 (−0.15 to +0.37)
     - met by the estimate, not shown
   * - A = 140
     - 4
     - 5.07 (4.92 to 5.29)
     - 5.03 (4.92 to 5.20)
     - +0.04 (−0.28 to +0.37)
     - met by the estimate, not shown
   * - A = 140
     - 8
     - 4.92 (4.82 to 5.07)
     - 4.91 (4.81 to 5.07)
     - +0.00 (−0.25 to +0.26)
     - met by the estimate, not shown

Every gap estimate is within the target, and none is shown at 95%
confidence. The point counts are in ``build/stats/report.txt``. Summed over
the six points, the fixed-point decoder made more errors than the
floating-point one at L = 1 and 2 (180 against 163 and 98 against 91 for
A = 12, 225 against 208 and 103 against 84 for A = 140) and about as many at
L = 4 and 8. The A = 12 curves at L = 1 and 8 fall slowly above 1% (15 and 12
errors at 2.00 and 2.25 dB for L = 1), so their upper ends lie beyond the
sweep, and the L = 1 estimate of +0.25 dB is exactly at the limit because
both curves hit 1.0% on a sweep point.

False detections
----------------

On a noise-only candidate a list decoder reports a false ``HIT`` with a
probability of about L × (number of RNTIs checked) × 2^−24, because each of
the L final paths passes a random 24-bit check with probability 2^−24. The
distributed check keeps a flagged path in the list without letting it win,
so the list cannot refill with paths that happen to pass. The soft bits of a
noise-only candidate are round(4n) with n of unit variance, clipped as above.

Showing the full-CRC bound at L = 8 with one RNTI (4.8 × 10^−7) needs the
upper 95% bound to fall below it. With no false detection that takes about
7.7 million decodes (6.3 million by the simpler rule of three).

.. list-table:: False detections on noise-only candidates, one RNTI
   :header-rows: 1

   * - Payload
     - L
     - CRC bits checked
     - Decodes
     - False detections
     - 95% interval
     - Bound
     - Result
     - Measured by
   * - A = 12
     - 8
     - 24
     - 10,000
     - 0
     - 0 to 3.7 × 10^−4
     - 4.8 × 10^−7
     - not shown
     - ``make stats``
   * - A = 140
     - 8
     - 24
     - 10,000
     - 0
     - 0 to 3.7 × 10^−4
     - 4.8 × 10^−7
     - not shown
     - ``make stats``
   * - A = 12
     - 8
     - 8
     - 3,000
     - 72
     - 1.88% to 3.01%
     - 3.12%
     - below the bound
     - ``make test-stats``
   * - A = 140
     - 8
     - 8
     - 1,500
     - 42
     - 2.03% to 3.77%
     - 3.12%
     - not above the bound
     - ``make test-stats``
   * - A = 12
     - 2
     - 8
     - 3,000
     - 16
     - 0.31% to 0.86%
     - 0.78%
     - not above the bound
     - ``make test-stats``

With 8 CRC bits the measured rates are 0.68 to 0.90 of the bound. If the
full-CRC rate is a similar fraction of its bound, a run of 7.7 million decodes
expects about three false detections and cannot show the bound either.
Showing it then needs more than 10^8 decodes. What 7.7 million decodes can
show is that the rate is not far above the bound. A decoder that pruned
failing paths is estimated to give about 2^−14 per candidate, or some 470 false
detections in such a run. The noise-only decodes of ``make stats`` (20,000
in its last 50 s) suggest about 5 hours on the same shared machine for 7.7
million.

The CI check uses the same law with only CRC bits 0 to 7 checked, through the
``crc_bits`` argument of ``plw_model.decoder.decode`` (a measurement option
whose default is the full check). The bound is then L × 2^−8, and a few
thousand decodes test it. The check fails when the lower 95% bound of the
measured rate is above the bound. A decoder that pruned failing paths and
refilled the list would pass nearly every noise-only candidate in this mode.

CI check
--------

``make test-stats`` runs seven checks with a fixed seed on 8 processes. The
block error rate points were measured by ``make stats`` with another seed
(the reference points in its report). At a point where the rate must be
high, the check fails when fewer errors are seen than the 0.1% quantile of a
binomial at the lower 95% bound of the measured rate. At a point where it
must be low, it fails when more are seen than the 99.9% quantile at the upper
bound.

.. list-table:: ``make test-stats``, seed 7321
   :header-rows: 1

   * - Check
     - Trials
     - Errors or false detections
     - Limit
   * - false detections, A = 12, L = 8, 8 CRC bits
     - 3,000
     - 72
     - lower 95% bound at most 3.12%
   * - false detections, A = 140, L = 8, 8 CRC bits
     - 1,500
     - 42
     - lower 95% bound at most 3.12%
   * - false detections, A = 12, L = 2, 8 CRC bits
     - 3,000
     - 16
     - lower 95% bound at most 0.78%
   * - BLER high, A = 12, L = 8, −1.5 dB
     - 1,000
     - 97
     - at least 66 (measured 311 of 3,000)
   * - BLER low, A = 12, L = 8, +0.5 dB
     - 4,000
     - 3
     - at most 14 (measured 9 of 12,000)
   * - BLER high, A = 140, L = 8, +4.0 dB
     - 600
     - 105
     - at least 65 (measured 337 of 2,000)
   * - BLER low, A = 140, L = 8, +5.5 dB
     - 2,000
     - 0
     - at most 8 (measured 2 of 6,000)

All seven checks pass. The run is deterministic for a given seed, whatever
``JOBS`` is.

Not yet shown
-------------

The following targets are not shown at 95% confidence by the runs above:

* The 0.25 dB gap at 1% BLER is met by every estimate and shown by none. At
  1,500 transmissions per point the ranges reach 0.1 to 0.35 dB either side
  of each crossing. Bringing the gap ranges within the limit takes roughly
  six times as many transmissions per point (``--trials 9000``) and, for
  A = 12 at L = 1 and 8, sweep points further above 1% (the sweep starts are
  set in ``dv/unit/stats/measure_stats.py``). At the rate of the run above
  that is about 3.5 hours on 8 processes.
* The full-CRC false-detection bound is not shown. 10,000 decodes per payload
  reach an upper bound of 3.7 × 10^−4, about 770 times the bound.

The gap ranges combine two 95% ranges end to end, which is not a joint 95%
confidence level, and they do not use the pairing of the trials. Only the
aggregation level where each payload has its highest code rate is measured.
The repetition case (aggregation level 16), where most channel values are
summed and clipped, is not measured.
