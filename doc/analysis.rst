Alpheratz-SCPPM performance analysis
####################################

The marker thresholds, the background range of the default ``NZ_MAX`` and the
word widths of the fixed-point decoder in the code and decoder specification
rest on the figures below, which also give the thresholds and background
limits for two to four combined apertures. ``make analysis`` computes the
marker and overflow figures for one to four apertures (programs
``dv/checks/sync_analysis.c`` and ``dv/checks/overflow_analysis.c``), and
``make fer`` compares the fixed-point decoder with the floating-point one
(``dv/checks/fer_compare.c``). Neither target is part of CI. The Monte Carlo
runs and the frame-error run use the C reference model's encoder, Poisson
channel, partial statistics and decoders. ``make analysis`` takes about three
minutes on one core of a loaded machine, nearly all of it in the marker Monte
Carlo runs.

Marker correlation
******************

Method
======

At a candidate beat the correlator counts the marker symbols whose pulse slot
holds a count of at least 1 (the metric ``H`` of the specification, section
"Correlation metric"). On random data a slot is nonzero with probability

``q = (1/M) (1 - exp(-(Ks + Kb))) + (1 - 1/M) (1 - exp(-Kb))``

because it carries the pulse of its symbol with probability ``1/M``. The
worst case is a bright signal (``Ks`` towards infinity), which gives
``q = 1/M + (1 - 1/M) (1 - exp(-Kb))``. At a candidate away from the real
marker ``H`` is binomial with 32 trials and probability ``q``.

Every beat of a frame period except the marker's own is a candidate. A
candidate that overlaps the real marker sees the marker's own pulses. A
candidate pulse slot that meets a marker pulse is a sure hit, one that meets
another marker slot is a background slot, and the rest are data slots. The
figures per frame are exact sums over these positions (each a sum of
independent binomials), combined as independent events over the frame period.
The per-position figure is the random-data tail alone, which is what
``LOCK_THR`` faces at the expected position.

False hits
==========

===  =========  =================  =========  =========  =======================
M    threshold  per frame, Kb = 0  Kb = 0.01  Kb = 0.05  per position, Kb = 0.01
===  =========  =================  =========  =========  =======================
16   12         9.24e-04           4.08e-03   2.39e-01   1.09e-06
16   13         9.35e-05           4.79e-04   4.84e-02   1.27e-07
16   14         8.37e-06           4.97e-05   7.96e-03   1.32e-08
16   15         6.63e-07           4.56e-06   1.14e-03   1.21e-09
16   16         4.65e-08           3.71e-07   1.45e-04   9.87e-11
16   17         2.90e-09           2.68e-08   1.63e-05   7.12e-12
32   10         2.17e-04           2.85e-03   5.22e-01   3.67e-07
32   11         1.30e-05           2.37e-04   1.18e-01   3.10e-08
32   12         6.95e-07           1.70e-05   1.86e-02   2.29e-09
32   13         3.34e-08           1.07e-06   2.47e-03   1.49e-10
32   14         1.43e-09           5.91e-08   2.87e-04   8.56e-12
32   15         5.50e-11           2.90e-09   2.95e-05   4.35e-13
64   9          1.39e-05           8.09e-04   7.22e-01   7.31e-08
64   10         5.15e-07           4.92e-05   1.78e-01   4.35e-09
64   11         1.64e-08           2.60e-06   2.59e-02   2.25e-10
64   12         4.53e-10           1.20e-07   3.08e-03   1.02e-11
64   13         1.09e-11           4.88e-09   3.20e-04   4.08e-13
64   14         2.30e-13           1.75e-10   2.93e-05   1.44e-14
128  8          2.12e-06           1.19e-03   9.95e-01   6.89e-08
128  9          4.44e-08           5.67e-05   5.66e-01   3.28e-09
128  10         8.01e-10           2.33e-06   1.06e-01   1.35e-10
128  11         1.26e-11           8.35e-08   1.31e-02   4.85e-12
128  12         1.73e-13           2.62e-09   1.35e-03   1.52e-13
128  13         2.09e-15           7.23e-11   1.22e-04   4.20e-15
===  =========  =================  =========  =========  =======================

The detection probability of a real marker at a mean of ``Ks`` signal photons
per pulse is the binomial tail with probability ``1 - exp(-(Ks + Kb))``. It
does not depend on ``M``.

=========  ===========  ===========  ===========
threshold  Ks = 1       Ks = 2       Ks = 4
=========  ===========  ===========  ===========
8          > 0.9999     > 0.9999     > 0.9999
11         0.9998       > 0.9999     > 0.9999
12         0.9993       > 0.9999     > 0.9999
13         0.9976       > 0.9999     > 0.9999
14         0.9931       > 0.9999     > 0.9999
16         0.9604       > 0.9999     > 0.9999
=========  ===========  ===========  ===========

The figures are at ``Kb = 0.01``.

Thresholds
==========

``ACQ_THR`` is the lowest threshold whose false-hit probability per frame is
below 1e-6 at ``Kb = 0.01`` with a bright signal, and ``LOCK_THR`` the lowest
whose probability at one position is below 1e-6. The specification's values
are in parentheses, and detection is at ``Ks = 1``.

===  ==================  ==================  ======================  ===================  ======================
M    ``ACQ_THR``         false hits a frame  detection at ACQ_THR    ``LOCK_THR``         detection at LOCK_THR
===  ==================  ==================  ======================  ===================  ======================
16   16 (16)             3.7e-7              0.960                   13 (13)              0.998
32   14 (14)             5.9e-8              0.993                   10 (10)              > 0.999
64   12 (12)             1.2e-7              0.999                   9 (9)                > 0.999
128  11 (11)             8.4e-8              > 0.999                 8 (8)                > 0.999
===  ==================  ==================  ======================  ===================  ======================

Every value agrees with the specification. At M = 32 the random-data
positions alone give 9.1e-7 a frame at threshold 13, but the candidates that
overlap the real marker add 1.6e-7 and bring the total to 1.07e-6, above the
rule. Threshold 14 meets it (5.9e-8) and lowers the detection probability at
``Ks = 1`` from 0.998 to 0.993, so 14 is the chosen value.

Monte Carlo
===========

The Monte Carlo run encodes random frames with the model, passes them through
its Poisson channel at ``Ks = 30`` (bright) and ``Kb = 0.01``, joins each frame
to the next and evaluates ``H`` at every beat of the first frame period other
than its marker. It counts the candidates over each threshold and the frames
with at least one. The run covers only the thresholds where hits are frequent
enough to count, and it confirms the exact figures there, including the
overlapping positions.

===  ======  =========  =================  =========  =================  =======
M    frames  threshold  positions a frame  exact      frames with a hit  exact
===  ======  =========  =================  =========  =================  =======
16   3000    9          1.162e+00          1.174e+00  0.68667            0.69093
16   3000    10         1.860e-01          2.034e-01  0.16600            0.18403
16   3000    11         2.567e-02          3.078e-02  0.02500            0.03031
16   3000    12         1.667e-03          4.092e-03  0.00167            0.00408
32   2000    7          1.714e+00          1.843e+00  0.82850            0.84448
32   2000    8          2.340e-01          2.535e-01  0.20600            0.22437
32   2000    9          2.350e-02          2.927e-02  0.02350            0.02885
32   2000    10         1.500e-03          2.853e-03  0.00150            0.00285
64   1200    6          1.441e+00          1.448e+00  0.76417            0.76525
64   1200    7          1.350e-01          1.404e-01  0.12917            0.13098
64   1200    8          1.667e-02          1.152e-02  0.01667            0.01145
64   1200    9          8.333e-04          8.096e-04  0.00083            0.00081
128  800     6          3.513e-01          3.234e-01  0.29375            0.27635
128  800     7          1.875e-02          2.136e-02  0.01875            0.02113
===  ======  =========  =================  =========  =================  =======

The counts of coded data run slightly below the binomial figures at the
higher thresholds (for M = 16 at threshold 11, 77 candidates against 92
expected), because the code's symbols are not independent. The binomial model
is the conservative one. Detection at the acquisition threshold was measured on
2,000 markers for each signal level: 0.960 (M = 16, ``ACQ_THR`` 16) and 0.991
(M = 32, threshold 14) at ``Ks = 1``, and every marker was detected at
``Ks = 2`` and 4 and at every ``LOCK_THR``.

Lock time
=========

The lock-regain target (lock within two codewords of clean input) counts
clean input in frames, a marker and its codeword, from the first frame of
clean input whose marker arrives whole. The time is measured in slot beats
from the first beat of that marker to the beat at which lock is declared,
which is the rise of ``o_irq`` for an enabled ``IRQ_STATUS.LOCK``. Lock must be
declared no later than the last beat of the second complete frame, so the
bound is exactly two frame periods from the first beat of the first complete
marker, with the delay of the interrupt counted in it. Beats of clean input
before that marker (part of a frame) are not counted, because no complete
marker lies in them. After a slip the clean input starts at the slip, and
after an erasure burst it starts with the first beat after the burst.

Sync enters VERIFY at the end of the first complete marker and LOCK at the end
of the next one, so lock is declared one frame period and one marker after the
first beat of the first complete marker: 1.008 (M = 16), 1.010 (32), 1.013 (64)
and 1.015 (128) frame periods, plus the few beats of the correlator and the
interrupt. A partial marker at the start of the clean input that still reaches
``ACQ_THR`` enters VERIFY earlier, and lock is then declared at the end of the
first complete marker.

Counted from the first beat of clean input that starts at a uniformly drawn
beat, the first complete marker arrives after half a frame period on average,
and the expected time to LOCK is 1.5 frame periods plus one marker, that is
1.508 (M = 16), 1.510 (32), 1.513 (64) and 1.515 (128) frame periods. The
worst case from the first clean beat starts one beat into a marker and takes
two frame periods plus the marker less one beat (2.008 at M = 16). With a
marker hit probability ``pa`` at ``ACQ_THR`` and ``pl`` at ``LOCK_THR`` the
expected number of markers from the first complete one to lock is
``(1 + pa (1 - pl)) / (pa pl)``, which gives 1.555 frame periods at M = 16 and
``Ks = 1`` and at most 1.517 at the other orders.

Apertures
=========

With aperture combining the correlator counts a marker slot as a hit when it
holds a nonzero count, not erased, in any enabled aperture. The apertures are
taken at equal background ``Kb`` each. A slot without a pulse is empty only
when it is empty in every aperture, so in ``K`` apertures it fires with
probability ``1 - (1 - (1 - exp(-Kb)))^K = 1 - exp(-K Kb)``. The pulse of a
data symbol lies in the same slot of every aperture, so more apertures add
background hits but no pulse hits. With a bright signal a random data slot is
nonzero with probability

``q = 1/M + (1 - 1/M) (1 - exp(-K Kb))``

and the marker slots that a candidate meets outside the marker's pulses fire
with ``1 - exp(-K Kb)``. Apart from these two probabilities the false-hit
figures are the sums described under Method above. A marker pulse is missed
only when it is empty in every aperture, so detection is the binomial tail
with probability ``1 - exp(-(S + K Kb))``, where ``S`` is the signal summed
over the apertures.

The thresholds below follow the rule of the section Thresholds at
``Kb = 0.01`` per aperture with a bright signal. The misses are at ``S = 1``,
the signal of the one-aperture figures shared by the apertures, which is the
hardest case for a given total. With ``Ks = 1`` in aperture 0 and 0.8, 0.6 and
0.4 of that in apertures 1 to 3, every miss probability of the table is below
1e-5. The last column is the mean time to LOCK in frame periods from a
uniformly drawn start of clean input at ``S = 1``, as in the section Lock
time.

===  =========  ===========  ==================  ===================  ============  ====================  ====================  ===============
M    apertures  ``ACQ_THR``  false hits a frame  miss at ``ACQ_THR``  ``LOCK_THR``  false hit a position  miss at ``LOCK_THR``  periods to LOCK
===  =========  ===========  ==================  ===================  ============  ====================  ====================  ===============
16   1          16           3.7e-7              3.96e-2              13            1.3e-7                2.41e-3               1.555
16   2          17           1.8e-7              7.43e-2              13            5.2e-7                2.10e-3               1.593
16   3          17           9.7e-7              6.84e-2              14            2.3e-7                5.36e-3               1.593
16   4          18           3.9e-7              1.20e-1              14            7.4e-7                4.73e-3               1.655
32   1          14           5.9e-8              6.87e-3              10            3.7e-7                4.90e-5               1.517
32   2          15           6.3e-8              1.56e-2              11            2.6e-7                1.73e-4               1.527
32   3          15           7.3e-7              1.40e-2              12            1.5e-7                5.51e-4               1.526
32   4          16           4.3e-7              2.96e-2              12            7.4e-7                4.72e-4               1.542
64   1          12           1.2e-7              7.49e-4              9             7.3e-8                1.01e-5               1.513
64   2          13           2.6e-7              2.10e-3              10            9.0e-8                4.08e-5               1.515
64   3          14           3.0e-7              5.36e-3              10            8.3e-7                3.39e-5               1.518
64   4          15           2.6e-7              1.25e-2              11            5.3e-7                1.24e-4               1.525
128  1          11           8.4e-8              2.05e-4              8             6.9e-8                1.80e-6               1.515
128  2          12           4.3e-7              6.43e-4              9             1.4e-7                8.32e-6               1.515
128  3          13           7.9e-7              1.83e-3              10            1.5e-7                3.39e-5               1.516
128  4          14           8.7e-7              4.73e-3              11            1.2e-7                1.24e-4               1.520
===  =========  ===========  ==================  ===================  ============  ====================  ====================  ===============

The rows for one aperture are the specification's values and figures.
``make analysis`` fails when a computed threshold differs from this table or
falls with more apertures. The registers reset to these values at every
``N_APERTURE``, and software that enables more apertures writes the values for
their number to ``SYNC_ACQ`` and ``SYNC_LOCK``. Left at the reset values, the
thresholds give more false hits with more apertures, up to 4.2e-5 a frame at
M = 16 and 2.1e-3 at M = 128 with four apertures, and up to 8.7e-5 at one
position. With the values of the table the mean time to LOCK stays below 1.7
frame periods at ``S = 1``, and the worst case without a miss is that of the
section Lock time.

The Monte Carlo run draws every aperture as a channel draw of its own from the
same encoded frame, at ``Ks = 30, 24, 18`` and 12 (bright) and ``Kb = 0.01``
each, and sums the counts slot by slot. It runs fewer frames than the run for
one aperture, so it checks a threshold only where at least 400 positions are
expected, which puts the band of 0.8 to 1.25 four standard deviations or more
from the expected count. The highest threshold checked in each run is below.

===  =========  ======  =========  =================  =========  =================  =======
M    apertures  frames  threshold  positions a frame  exact      frames with a hit  exact
===  =========  ======  =========  =================  =========  =================  =======
16   2          600     9          2.762e+00          2.855e+00  0.94333            0.94250
16   3          600     10         1.350e+00          1.347e+00  0.73833            0.73999
16   4          600     10         2.870e+00          2.889e+00  0.94500            0.94442
32   2          400     8          9.125e-01          1.013e+00  0.61000            0.63822
32   3          400     8          2.905e+00          3.093e+00  0.95500            0.95520
32   4          400     9          1.452e+00          1.537e+00  0.77000            0.78561
64   2          240     6          7.733e+00          7.953e+00  0.99583            0.99965
64   3          240     7          4.537e+00          4.595e+00  0.99583            0.98991
64   4          240     8          2.408e+00          2.487e+00  0.92500            0.91689
128  2          160     6          3.544e+00          3.653e+00  0.98125            0.97411
128  3          160     7          2.569e+00          2.515e+00  0.95000            0.91914
128  4          160     7          1.064e+01          1.014e+01  1.00000            0.99996
===  =========  ======  =========  =================  =========  =================  =======

The lower thresholds of each run agree within 5%. Above these thresholds each
run counts a few positions or none, and they scatter on both sides of the
exact figures. The largest excess is one position at 16 in the run for four
apertures at M = 16, where 0.025 were expected.

Detection does not depend on M, so it was measured at M = 16 alone, on 1,000
markers for each number of apertures at ``S = 1``, split in the proportions of
the relative signals 1.0, 0.8, 0.6 and 0.4 (in thousandths 556 and 444, then
417, 333 and 250, then 357, 286, 214 and 143).

=========  ===========  =================  ============  =================
apertures  ``ACQ_THR``  detection (exact)  ``LOCK_THR``  detection (exact)
=========  ===========  =================  ============  =================
2          17           0.934 (0.926)      13            0.998 (0.998)
3          17           0.929 (0.932)      14            0.990 (0.995)
4          18           0.883 (0.880)      14            0.998 (0.995)
=========  ===========  =================  ============  =================

Partial-statistics overflow
***************************

A symbol overflows when more than ``NZ_MAX`` of its observed slots are
nonzero, the pulse slot included. With the pulse slot nonzero with probability
``1 - exp(-(Ks + Kb))`` and every other slot with ``1 - exp(-Kb)``, the symbol
probability is a binomial tail over the ``M - 1`` other slots, and a codeword
of ``15120 / m`` symbols overflows when any of them does. The tables are at
``Ks = 2``.

.. table:: Overflow probability a codeword at M = 16

   ======  ========  ========  ========  ========  ========  ========  ========
   Kb      NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
   ======  ========  ========  ========  ========  ========  ========  ========
   0.0001  3.42e-03  1.49e-06  4.46e-10  9.80e-14  1.63e-17  2.10e-21  2.10e-25
   0.0002  1.36e-02  1.19e-05  7.12e-09  3.13e-12  1.04e-15  2.69e-19  5.37e-23
   0.0005  8.19e-02  1.85e-04  2.77e-07  3.05e-10  2.54e-13  1.63e-16  8.18e-20
   0.001   2.88e-01  1.47e-03  4.42e-06  9.71e-09  1.62e-11  2.08e-14  2.08e-17
   0.002   7.40e-01  1.16e-02  6.99e-05  3.08e-07  1.03e-09  2.64e-12  5.28e-15
   0.005   1.00e+00  1.62e-01  2.65e-03  2.91e-05  2.43e-07  1.56e-09  7.82e-12
   0.01    1.00e+00  7.40e-01  3.95e-02  8.84e-04  1.48e-05  1.90e-07  1.90e-09
   0.02    1.00e+00  1.00e+00  4.41e-01  2.52e-02  8.51e-04  2.20e-05  4.41e-07
   0.05    1.00e+00  1.00e+00  1.00e+00  8.39e-01  1.42e-01  9.85e-03  5.00e-04
   0.1     1.00e+00  1.00e+00  1.00e+00  1.00e+00  9.97e-01  5.35e-01  7.54e-02
   ======  ========  ========  ========  ========  ========  ========  ========

.. table:: Overflow probability a codeword at M = 32

   ======  ========  ========  ========  ========  ========  ========  ========
   Kb      NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
   ======  ========  ========  ========  ========  ========  ========  ========
   0.0001  1.21e-02  1.17e-05  8.21e-09  4.43e-12  1.92e-15  6.86e-19  2.06e-22
   0.0002  4.73e-02  9.36e-05  1.31e-07  1.42e-10  1.23e-13  8.76e-17  5.26e-20
   0.0005  2.60e-01  1.45e-03  5.08e-06  1.37e-08  2.97e-11  5.31e-14  7.96e-17
   0.001   6.97e-01  1.14e-02  8.04e-05  4.34e-07  1.88e-09  6.71e-12  2.01e-14
   0.002   9.91e-01  8.62e-02  1.26e-03  1.36e-05  1.18e-07  8.39e-10  5.03e-12
   0.005   1.00e+00  7.33e-01  4.49e-02  1.23e-03  2.67e-05  4.77e-07  7.15e-09
   0.01    1.00e+00  1.00e+00  4.82e-01  3.46e-02  1.52e-03  5.42e-05  1.62e-06
   0.02    1.00e+00  1.00e+00  1.00e+00  5.91e-01  7.40e-02  5.45e-03  3.28e-04
   0.05    1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  8.07e-01  2.18e-01
   0.1     1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   ======  ========  ========  ========  ========  ========  ========  ========

.. table:: Overflow probability a codeword at M = 64

   ======  ========  ========  ========  ========  ========  ========  ========
   Kb      NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
   ======  ========  ========  ========  ========  ========  ========  ========
   0.0001  4.15e-02  8.61e-05  1.29e-07  1.52e-10  1.47e-13  1.20e-16  8.40e-20
   0.0002  1.55e-01  6.86e-04  2.06e-06  4.85e-09  9.38e-12  1.53e-14  2.14e-17
   0.0005  6.48e-01  1.05e-02  7.92e-05  4.67e-07  2.26e-09  9.18e-12  3.21e-14
   0.001   9.83e-01  7.95e-02  1.24e-03  1.46e-05  1.41e-07  1.15e-09  8.01e-12
   0.002   1.00e+00  4.70e-01  1.87e-02  4.44e-04  8.57e-06  1.39e-07  1.95e-09
   0.005   1.00e+00  1.00e+00  4.73e-01  3.68e-02  1.80e-03  7.29e-05  2.55e-06
   0.01    1.00e+00  1.00e+00  1.00e+00  6.09e-01  8.57e-02  7.21e-03  5.04e-04
   0.02    1.00e+00  1.00e+00  1.00e+00  1.00e+00  9.70e-01  4.28e-01  7.43e-02
   0.05    1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   0.1     1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   ======  ========  ========  ========  ========  ========  ========  ========

.. table:: Overflow probability a codeword at M = 128

   ======  ========  ========  ========  ========  ========  ========  ========
   Kb      NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
   ======  ========  ========  ========  ========  ========  ========  ========
   0.0001  1.38e-01  6.17e-04  1.91e-06  4.70e-09  9.55e-12  1.65e-14  2.48e-17
   0.0002  4.45e-01  4.88e-03  3.03e-05  1.49e-07  6.05e-10  2.09e-12  6.27e-15
   0.0005  9.73e-01  7.17e-02  1.15e-03  1.41e-05  1.43e-07  1.24e-09  9.27e-12
   0.001   1.00e+00  4.34e-01  1.74e-02  4.29e-04  8.70e-06  1.50e-07  2.25e-09
   0.002   1.00e+00  9.85e-01  2.25e-01  1.23e-02  5.02e-04  1.73e-05  5.17e-07
   0.005   1.00e+00  1.00e+00  9.99e-01  5.93e-01  8.61e-02  7.66e-03  5.72e-04
   0.01    1.00e+00  1.00e+00  1.00e+00  1.00e+00  9.69e-01  4.42e-01  8.24e-02
   0.02    1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   0.05    1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   0.1     1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00  1.00e+00
   ======  ========  ========  ========  ========  ========  ========  ========

The background at which the overflow probability reaches 1e-3 per codeword:

===  ========  ========  ========  ========  ========  ========  ========
M    NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
===  ========  ========  ========  ========  ========  ========  ========
16   5.40e-05  8.79e-04  3.91e-03  1.03e-02  2.06e-02  3.53e-02  5.48e-02
32   2.87e-05  4.41e-04  1.89e-03  4.79e-03  9.30e-03  1.55e-02  2.32e-02
64   1.53e-05  2.27e-04  9.48e-04  2.36e-03  4.52e-03  7.40e-03  1.10e-02
128  8.19e-06  1.18e-04  4.83e-04  1.19e-03  2.25e-03  3.66e-03  5.39e-03
===  ========  ========  ========  ========  ========  ========  ========

The default ``NZ_MAX = 4`` keeps the overflow below 1e-3 per codeword up to a
background of 3.9e-3 photons per slot at M = 16, 1.9e-3 at M = 32, 9.5e-4 at
M = 64 and 4.8e-4 at M = 128.

Apertures
=========

With aperture combining a slot of a symbol fired when it fired in any enabled
aperture, and the symbol overflows when more than ``NZ_MAX`` of its slots
fired. The apertures have equal background ``Kb`` each, and each sees its own
pulse in the same slot. Aperture 0 takes ``Ks = 2`` as above and apertures 1
to 3 take 0.8, 0.6 and 0.4 of that, the relative signals that the frame-error
comparison uses for four apertures. ``K`` apertures take the first ``K`` of
them, so the summed signal ``S`` is 2.0, 3.6, 4.8 and 5.6. The pulse slot
fires with probability ``1 - exp(-(S + K Kb))`` and every other slot with
``1 - exp(-K Kb)``, and the overflow is the binomial tail of one aperture with
these two probabilities. The table gives the background per aperture at which
the overflow probability reaches 1e-3 per codeword.

===  =========  ========  ========  ========  ========  ========  ========  ========
M    apertures  NZ_MAX 2  NZ_MAX 3  NZ_MAX 4  NZ_MAX 5  NZ_MAX 6  NZ_MAX 7  NZ_MAX 8
===  =========  ========  ========  ========  ========  ========  ========  ========
16   1          5.40e-05  8.79e-04  3.91e-03  1.03e-02  2.06e-02  3.53e-02  5.48e-02
16   2          2.55e-05  4.22e-04  1.90e-03  5.01e-03  1.01e-02  1.74e-02  2.70e-02
16   3          1.68e-05  2.80e-04  1.26e-03  3.33e-03  6.70e-03  1.15e-02  1.80e-02
16   4          1.26e-05  2.10e-04  9.43e-04  2.49e-03  5.02e-03  8.65e-03  1.35e-02
32   1          2.87e-05  4.41e-04  1.89e-03  4.79e-03  9.30e-03  1.55e-02  2.32e-02
32   2          1.35e-05  2.12e-04  9.16e-04  2.34e-03  4.56e-03  7.60e-03  1.14e-02
32   3          8.93e-06  1.41e-04  6.08e-04  1.55e-03  3.03e-03  5.05e-03  7.61e-03
32   4          6.68e-06  1.05e-04  4.55e-04  1.16e-03  2.27e-03  3.79e-03  5.70e-03
64   1          1.53e-05  2.27e-04  9.48e-04  2.36e-03  4.52e-03  7.40e-03  1.10e-02
64   2          7.23e-06  1.09e-04  4.60e-04  1.15e-03  2.21e-03  3.64e-03  5.40e-03
64   3          4.77e-06  7.22e-05  3.05e-04  7.66e-04  1.47e-03  2.42e-03  3.59e-03
64   4          3.57e-06  5.41e-05  2.29e-04  5.74e-04  1.10e-03  1.81e-03  2.69e-03
128  1          8.19e-06  1.18e-04  4.83e-04  1.19e-03  2.25e-03  3.66e-03  5.39e-03
128  2          3.86e-06  5.65e-05  2.34e-04  5.81e-04  1.10e-03  1.80e-03  2.66e-03
128  3          2.55e-06  3.74e-05  1.55e-04  3.86e-04  7.34e-04  1.20e-03  1.77e-03
128  4          1.91e-06  2.80e-05  1.16e-04  2.89e-04  5.50e-04  8.97e-04  1.32e-03
===  =========  ========  ========  ========  ========  ========  ========  ========

At the default ``NZ_MAX = 4`` the limit per aperture falls from 3.91e-3
photons per slot with one aperture to 1.90e-3, 1.26e-3 and 9.43e-4 with two,
three and four at M = 16, and from 4.83e-4 to 2.34e-4, 1.55e-4 and 1.16e-4 at
M = 128. It lies 3% to 3.5% below the one-aperture limit divided by the number
of apertures, because the summed signal fires the pulse slot more often. The
signal model matters little. Apertures that share ``S = 2`` have limits up to
3.6% higher, and a pulse that always fires gives limits 3.6% lower with one
aperture and at most 0.7% lower with two or more.

At the one-aperture limit of each order, two apertures overflow 1.7% of
codewords, three 8.1% to 8.2% and four 22.5% to 22.9%. At M = 16 and 3.9e-3
photons per slot in each of four apertures the overflow is 22.7% of codewords
(20.2% when the apertures share ``S = 2``, and 22.8% with a pulse that always
fires).

The Monte Carlo run encodes codewords with the model, draws its channel once
for each aperture at the signals above, sums the counts slot by slot and
counts the symbols that the model's partial statistics flag at ``NZ_MAX = 4``.
The model's channel takes photon rates in thousandths, so the run next to the
four-aperture figure at M = 16 is at ``Kb = 0.004``. Both counts must lie
within four standard deviations of the exact figures. ``make analysis`` also
fails when a limit misses the target, does not grow with ``NZ_MAX`` or does
not fall with more apertures.

===  =========  =====  =========  ==========================  ============================
M    apertures  Kb     codewords  symbols overflowed (exact)  codewords overflowed (exact)
===  =========  =====  =========  ==========================  ============================
16   4          0.004  1,000      278 (283.7)                 0.238 (0.247)
64   3          0.001  300        31 (31.2)                   0.097 (0.099)
128  2          0.002  300        1,140 (1,123.0)             0.977 (0.976)
===  =========  =====  =========  ==========================  ============================

Fixed-point loss
****************

The fixed-point decoder and the floating-point log-MAP decoder of the C
reference model decode the same frames from the same Poisson channel draws,
at rate 1/2 with an iteration limit of 16 and CRC early stopping. The
fixed-point decoder runs the default build (``NZ_MAX`` 4, ``LLR_W`` 7,
``SM_W`` 8, ``N_OUTER`` 8) with ``SCALE`` and ``E`` set from the true ``Ks``
and ``Kb`` as the specification prescribes. The floating-point decoder sees
the full slot counts with the same ``Ks`` and ``Kb``. A frame is in error when
any decided info bit differs from the sent one, and for the fixed-point
decoder also when a symbol overflowed. The background is ``Kb = 0.001`` at
both orders. At the levels of the run the overflow probability per codeword
is 3.1e-6 at M = 16 and 8.9e-4 to 9.1e-4 at M = 64, so overflow stays below
1e-3 and the comparison measures the arithmetic. Note that at M = 64 this
background sits close to the ``NZ_MAX = 4`` limit (9.5e-4 at ``Ks = 2``).

Method
======

Each order is run at two levels of ``Ks`` that bracket a frame error rate of
1e-2 for both decoders. A level is run in chunks of 250 frames. Frame ``i`` of
a level takes its data from seed ``1 + i`` and its channel from a seed that
packs the order, the level and ``i``, so no two frames of a run share a
channel draw, and every chunk is a process of its own. ``make fer`` runs the
chunks that ``FER_POINTS`` names (order, level in dB and number of chunks for
each point) and then combines them, and it runs several chunks at once under
``make -j``. The results below come from::

    make -j3 fer FER_POINTS="16:-0.30:111 16:-0.40:15 64:0.00:150 64:-0.15:9"

The levels were chosen from a shorter run of 750 to 1,000 frames at -0.28,
-0.32, -0.36 and -0.40 dB (M = 16) and at 0.00, -0.05, -0.10 and -0.15 dB
(M = 64), so that both decoders sit far enough from 1e-2 (a factor of about
1.3 or more) for their 95% bounds at 100 errors to stay on one side of it.
They are -0.30 and -0.40 dB at M = 16 and 0.00 and -0.15 dB at M = 64, and the
chunks of the shorter run at those levels count towards the results. Chunks
were then added at each level until both decoders had at least 100 frame
errors there, first at M = 16 and then at M = 64, with three processes. The
upper level at M = 64 needed 37,500 frames for the floating-point decoder to
pass 100 errors. Every point has at least 100 errors for both decoders.

The level at a frame error rate of 1e-2 is interpolated linearly in the
logarithm of the error rate between the two levels. Its range takes the 95%
Clopper-Pearson bounds of both levels, the lower bounds for one end and the
upper bounds for the other. The range of the gap runs from the lower end of
the fixed-point range less the upper end of the floating-point range to the
upper end less the lower end. It ignores that both decoders see the same
frames, so it is wider than the uncertainty of the gap itself. ``make fer``
passes an order only when the upper end of its gap range is within 0.2 dB.

One frame takes about 0.07 s in the fixed-point decoder and 0.22 s in the
floating-point decoder at M = 16, and 0.15 s and 0.36 s at M = 64, on one
core of a loaded machine.

Results
=======

.. list-table:: Frame errors of ``make fer``
   :header-rows: 1

   * - M
     - Ks (dB)
     - frames
     - fixed-point errors (FER, 95% range)
     - floating-point errors (FER, 95% range)
     - fixed only
     - floating only
     - overflows
   * - 16
     - -0.30
     - 27,750
     - 145 (5.23e-03, 4.41e-03 to 6.15e-03)
     - 100 (3.60e-03, 2.93e-03 to 4.38e-03)
     - 55
     - 10
     - 0
   * - 16
     - -0.40
     - 3,750
     - 155 (4.13e-02, 3.52e-02 to 4.82e-02)
     - 119 (3.17e-02, 2.64e-02 to 3.79e-02)
     - 42
     - 6
     - 0
   * - 64
     - 0.00
     - 37,500
     - 155 (4.13e-03, 3.51e-03 to 4.84e-03)
     - 104 (2.77e-03, 2.27e-03 to 3.36e-03)
     - 63
     - 12
     - 27
   * - 64
     - -0.15
     - 2,250
     - 135 (6.00e-02, 5.05e-02 to 7.06e-02)
     - 112 (4.98e-02, 4.12e-02 to 5.96e-02)
     - 27
     - 4
     - 1

.. list-table:: Level at a frame error rate of 1e-2
   :header-rows: 1

   * - M
     - fixed point
     - floating point
     - gap
     - target
   * - 16
     - -0.332 dB (-0.340 to -0.325)
     - -0.348 dB (-0.356 to -0.339)
     - +0.015 dB (-0.001 to +0.032)
     - 0.2 dB
   * - 64
     - -0.050 dB (-0.059 to -0.041)
     - -0.067 dB (-0.077 to -0.057)
     - +0.017 dB (-0.002 to +0.036)
     - 0.2 dB

At M = 16 the fixed-point decoder reaches a frame error rate of 1e-2
0.015 dB above the floating-point decoder, and the whole range of the gap,
-0.001 to +0.032 dB, is well inside the 0.2 dB target. The frames that only
one decoder lost agree with this: 55 against 10 at -0.30 dB and 42 against 6
at -0.40 dB. The fixed-point error rate is 1.3 to 1.45 times the
floating-point one at both levels, which on this waterfall (about 0.9 decades
in 0.1 dB) is near 0.015 dB.

At M = 64 the gap is 0.017 dB with a range of -0.002 to +0.036 dB, also well
inside the target, with 63 frames lost by the fixed-point decoder alone
against 12 by the floating-point one at 0.00 dB. Twenty-seven frames at 0.00 dB
(7.2e-4 a codeword, against 9.1e-4 expected) and one at -0.15 dB overflowed
and count as fixed-point errors, so part of the gap at M = 64 is the
``NZ_MAX`` limit rather than the arithmetic.

Apertures
=========

``make fer-ap`` runs the same comparison with four apertures of relative
signal 1.0, 0.8, 0.6 and 0.4 (the level is aperture 0's ``Ks``) at an equal
background of 4e-4 photons a slot per aperture at M = 16 and 1e-4 at M = 64,
below the four-aperture overflow limits of Partial-statistics overflow, and
with aperture 0 alone on the same draws, so that the combining gain is a
paired comparison. Aperture ``a`` draws from the seed plus ``a`` times 2^32.
The floating-point decoder combines the apertures exactly: an observed slot
adds ``count ln(1 + Ks_a / Kb_a)`` and an erased one ``Ks_a`` for every
enabled aperture. Each mode also runs with dead time. After a detection in an
aperture (a count of 1 or more in a slot that is not erased) the next 16
slots of that aperture are erased, across beats and symbols. Counts drawn in
those slots are kept but neither detect nor extend the dead time, and a slot
erased by a burst does not detect. Dead time often leaves two runs of erased
slots in one aperture's symbol, so the loss measured with it includes the
rule for two bursts of the code and decoder specification.

At M = 16 the run below has at least 100 frame errors for each decoder at
every point of the two four-aperture curves. The levels bracket FER 1e-2, and
the crossing is interpolated in log FER between them, with the range from the
95% bounds of each point as for one aperture.

=================  ========  =============  =============  =========  ====================
mode               level dB  frames         fixed / float  gap dB     gap range dB
                             a point        errors
=================  ========  =============  =============  =========  ====================
four               -4.80     5,500          154 / 127
four               -4.76     12,000         163 / 124
four               -4.72     25,000         129 / 109      +0.011     -0.004 to +0.027
four-dead          -4.15     5,000          149 / 113
four-dead          -4.11     13,000         162 / 121
four-dead          -4.08     25,000         165 / 118      +0.014     -0.002 to +0.029
=================  ========  =============  =============  =========  ====================

The fixed-point decoder reaches FER 1e-2 at -4.747 dB without dead time and at
-4.100 dB with it, against -4.758 and -4.113 dB for the floating-point one, so
both gaps are far inside the 0.2 dB target (``make -j4 fer-ap
FER_AP_POINTS="four:16:-4.80:22 four:16:-4.76:48 four:16:-4.72:100
four-dead:16:-4.15:20 four-dead:16:-4.11:52 four-dead:16:-4.08:100
alone:16:-0.43:20 alone:16:-0.40:40"``). Dead time costs 0.65 dB at M = 16.
Aperture 0 alone on the same draws reaches FER 1e-2 at -0.406 dB in the
floating-point decoder, which puts the combining gain of four apertures at
+4.35 dB (at least +4.33 dB over the 95% range), and +4.34 dB for the
fixed-point decoder with four apertures against the floating-point one alone.
The two aperture 0 points have 81 and 89 floating-point errors, fewer than a
figure of the comparison needs, and the fixed-point curve of aperture 0 alone
stays above FER 1e-2 at both (114 and 109 errors), so its own crossing and
gain are not resolved.

At M = 64 the run did not reach a figure. One level (-4.65 dB, 6,500 frames)
has 133 and 114 errors at FER 0.020 and 0.018, and the levels below it were
not completed. An earlier pilot of 1,000 frames a point crossed FER 1e-2 at
M = 64 with dead time and gave a gap of 0.000 dB and a combining gain of
4.5 dB, with fewer than 30 errors a point, which is not a figure. A frame at
M = 64 takes about 0.5 s of both decoders, so a curve of three levels with 100
errors each is about 6 processor hours.

State-metric width
******************

The check ``test-smw-check`` (part of CI) decodes a rate 1/2 frame of all-one
user bytes at M = 16 from a clean channel (pulse count 15, ``SCALE`` 64). The
inner extrinsics of the coded bits of the run reach full scale (-63 for c0 and
+63 for c1 at ``LLR_W = 7``) at 7,286 of the steps 100 to 7,400. The steps left
out lie next to an inner segment start, where the first pass knows no state. A
first outer pass written from the specification's outer SISO reproduces the
model's extrinsics exactly at ``SM_W`` 8 and 5.

===========================================  ==================  ==========
outer pass                                   c1 extrinsic         zero
===========================================  ==================  ==========
``SM_W = 8`` (default)                       62 to 63            none
``SM_W = 5``, the same full-scale priors     0                   all
``SM_W = 5`` in both SISOs                   0 and 24 alternate  half
===========================================  ==================  ==========

With five bits the outer alpha and beta of every state saturate at 15/8 within
a few steps and stop telling the states apart, so the c1 extrinsics of the run
fall to 0. When the inner SISO also runs at ``SM_W = 5`` its extrinsics for the
first bit of every symbol are limited to -15, because they depend on the inner
state metric. The outer pass then sees weaker priors on every other c0 and
settles in a different pattern, with 0 and 24 in turn. Either way the run
loses most of its information, which is why the specification reads the
reference design's ``w = 5`` as five integer bits and sets ``SM_W = 8``.
