Alpheratz-SCPPM code and decoder specification
###############################################

Alpheratz-SCPPM carries user frames over a photon-counting optical link with a
serially concatenated pulse-position-modulation code. An outer (5,7)
convolutional code is followed by a block interleaver, an accumulator and a
PPM mapping. The decoder alternates soft-in soft-out passes over the inner and
the outer trellis. This document defines the code, the slot stream and the
fixed-point decoder bit-exactly. The encoder, the C reference model and the RTL
all follow it. What is seen at the ports and registers is specified in the
interface specification.

Notation
********

Bits are numbered from 0 in transmission order. A word written as an integer
from bits ``b_0 .. b_(n-1)`` has ``b_0`` as its most significant bit. ``M`` is
the PPM order and ``m = log2 M`` (4, 5, 6 or 7). ``mod`` is the non-negative
remainder. ``sat_n(x)`` clamps an integer to the symmetric range
``-(2^(n-1) - 1) .. 2^(n-1) - 1``, and ``usat_n(x)`` clamps a non-negative
integer to ``0 .. 2^n - 1``.

Code definition
***************

Frame
=====

.. list-table::
   :header-rows: 1

   * - field
     - rate 1/2
     - rate 2/3
   * - user data
     - 940 bytes (7,520 bits)
     - 1,255 bytes (10,040 bits)
   * - fill (zero)
     - 6 bits
     - 6 bits
   * - CRC-32
     - 32 bits
     - 32 bits
   * - tail (zero)
     - 2 bits
     - 2 bits
   * - trellis inputs ``T``
     - 7,560
     - 10,080

User bytes are sent in order, each most significant bit first. The info bits
``u_0 .. u_(T-1)`` are the data bits, the fill bits, the CRC bits and the two
tail bits, in that order.

The CRC uses the polynomial 0x04C11DB7, is not reflected, starts from
0xFFFFFFFF and has no final inversion. It runs over the data and fill bits,
one bit at a time (the register shifts left and the polynomial is added when
the bit shifted out differs from the input bit). The 32-bit result is sent
most significant bit first. The receiver passes a frame when the CRC register,
run over bits ``u_0 .. u_(T-3)`` (data, fill and the received CRC field), ends
at zero. The preset keeps an all-zero decision vector from passing.

Outer code
==========

The outer code is the feedforward (5,7) code with four states. The state
before step ``t`` is ``S_t = 2 u_(t-1) + u_(t-2)`` with ``u_(-1) = u_(-2) = 0``.
Step ``t`` emits

* ``c0_t = u_t xor u_(t-2)`` (octal 5),
* ``c1_t = u_t xor u_(t-1) xor u_(t-2)`` (octal 7),

and moves to ``S_(t+1) = 2 u_t + u_(t-1)``. The two tail bits return the
trellis to state 0.

Coded-bit order and puncturing
==============================

Both rates give exactly 15,120 coded bits ``x = 0 .. 15119``.

* Rate 1/2: step ``t`` gives coded bits ``2t`` (``c0_t``) and ``2t + 1``
  (``c1_t``).
* Rate 2/3: ``c0`` of every odd step is punctured. Steps ``2p`` and ``2p + 1``
  give coded bits ``3p`` (``c0_2p``), ``3p + 1`` (``c1_2p``) and ``3p + 2``
  (``c1_(2p+1)``).

Interleaver
===========

Coded bit ``x`` becomes inner bit ``y = pi(x)``, with the quadratic
permutation polynomial

``pi(x) = (11 x + 210 x^2) mod 15120``.

210 contains every prime factor of 15120 and 11 is coprime to it, so ``pi`` is
a bijection. For every ``B`` that divides 15120, ``pi(x) mod B`` depends only on
``x mod B``, which makes the banked memories conflict-free (see the memory
layout below). In particular ``pi(x) mod 4 = x mod 4``.

The permutation is evaluated incrementally in hardware. With
``d(x) = pi(x + 1) - pi(x) = 11 + 210 (2x + 1)``, taken mod 15120, each step
adds ``d(x)`` to ``pi(x)`` and ``420`` to ``d(x)``, both mod 15120.

Inner code
==========

The accumulator starts in state 0 at every codeword and is not terminated.
Inner bits ``b_0 .. b_15119`` are grouped ``m`` at a time into
``S = 15120 / m`` PPM symbols (3,780, 3,024, 2,520 and 2,160 for M = 16, 32,
64 and 128). Symbol ``k`` takes the input bits ``u_i = b_(mk+i)``,
``i = 0 .. m-1``. With the accumulator state ``s`` before the symbol, the
accumulated bits are

``a_i = s xor u_0 xor .. xor u_i``

and the state after the symbol is ``a_(m-1)``. The accumulated word
``A = a_0 .. a_(m-1)`` selects the pulse slot through the anti-Gray table.

Anti-Gray table
===============

Slot ``j`` of a symbol carries the label ``L(j)``, an m-bit word. With
``g(i) = i xor (i >> 1)`` on ``m - 1`` bits,

* ``L(2i) = g(i)`` (most significant bit 0),
* ``L(2i + 1) = not L(2i)`` (all m bits inverted).

The pulse goes into the slot whose label equals ``A``. The table is a bijection
for every m, because the even slots take every word with a leading 0 exactly
once and the odd slots their complements. Slots ``2i`` and ``2i + 1`` differ in
all m bits and slots ``2i + 1`` and ``2i + 2`` in ``m - 1`` bits. Because
``L`` of state 1 is the complement of ``L`` of state 0 for the same input word,
the two edges that reach a slot come from different states.

The labels for M = 16 are, slot 0 first:
0, 15, 1, 14, 3, 12, 2, 13, 6, 9, 7, 8, 5, 10, 4, 11.

Slot stream and marker
**********************

The slot stream carries 16 slots a beat. Lane ``i`` of a beat is bits
``4i + 3 .. 4i`` of the 64-bit data word, and bit ``i`` of the 16-bit erasure
mask marks that lane erased. Every PPM symbol starts on lane 0 of a beat, so
a symbol takes ``M / 16`` beats and slot ``j`` sits in beat ``j div 16`` of
the symbol, lane ``j mod 16``. A count saturates at 15.

Every codeword is preceded by a marker of 32 PPM symbols. The frame period is
therefore

.. list-table::
   :header-rows: 1

   * - M
     - marker beats
     - codeword beats
     - frame period (beats)
   * - 16
     - 32
     - 3,780
     - 3,812
   * - 32
     - 64
     - 6,048
     - 6,112
   * - 64
     - 128
     - 10,080
     - 10,208
   * - 128
     - 256
     - 17,280
     - 17,536

Marker symbol ``j`` (``j = 0 .. 31``) has its pulse in slot ``p_j``. The
pulse positions are taken from the sequence of the generator
``x^15 + x^14 + 1``. The 15-bit register starts at all ones, each step
outputs ``r_14 xor r_13`` and shifts that bit in at ``r_0``. The first 1,288
outputs are discarded, and ``p_j`` is the m-bit word formed by outputs
``1288 + mj .. 1288 + mj + m - 1``. This offset gives the lowest symbol-shift
sidelobes (3, 2, 1 and 1 coinciding pulses for M = 16 to 128) among the first
2,000 offsets.

.. list-table:: Marker pulse slots
   :header-rows: 1

   * - M
     - ``p_0 .. p_31``
   * - 16
     - 9 8 0 15 5 0 2 3 14 0 12 8 4 2 11 1 8 15 10 5 2 1 13 14 12 4 12 6 9 10 9 7
   * - 32
     - 19 0 7 21 0 8 31 0 25 1 1 11 3 3 29 5 4 7 15 12 9 17 20 26 18 29 15 23 7 16 25 8
   * - 64
     - 38 0 61 16 8 62 3 8 16 43 6 15 41 18 7 30 49 12 26 26 37 53 61 51 48 50 34 10 60 51 56 42
   * - 128
     - 76 3 106 2 31 3 16 66 88 99 116 82 14 123 9 70 77 37 107 119 30 12 81 10 121 79 69 40 39 124 52 2

A marker of 32 symbols at every M keeps the number of marker pulses
independent of M. A marker of fixed slot length would leave only four pulses
at M = 128, too few to tell a marker from data at a low signal level.

Apertures
=========

The decoder receives the slot stream through up to ``N_APERTURE`` apertures,
each with its own detector array, and sees it as one combined stream. Every
combined beat holds, for each aperture ``a``, 16 counts ``count_a`` and an
erasure mask, aligned so that lane ``i`` of every aperture holds the same slot
of the code. The interface specification (Aperture combining) gives the
alignment. An aperture that is not enabled has every slot erased with count 0,
and so has an aperture that is absent at that beat. In loopback the encoder's
stream is aperture 0 and every other aperture is disabled.

Slot ``j`` *fired* in aperture ``a`` when that aperture observed it (the slot
is not erased in ``a``) with a count of at least 1.

Correlation metric
==================

The correlator is evaluated at every combined beat ``t`` as a candidate
marker start. Its metric ``H(t)`` is the number of marker symbols ``j`` whose
pulse slot ``p_j`` fired in at least one enabled aperture. An erased slot adds
nothing. A hit is ``H(t) >= threshold``.

Acquisition uses the threshold ``ACQ_THR`` and the check at an expected marker
position uses ``LOCK_THR``. Every PPM order has its own pair in the registers,
with the values below as reset values, and a marker is always checked with the
pair of the order being searched or tracked. ``ACQ_THR`` is the lowest
threshold whose false-hit probability per frame is below 1e-6, counting random
data and the positions that overlap the marker itself, at a background of 0.01
photons per slot with a bright signal and one aperture. ``LOCK_THR`` is the
lowest whose false-hit probability at one position is below 1e-6. The
performance analysis (Marker correlation) gives the derivation, the false-hit
and detection probabilities and the figures at other backgrounds.

Every enabled aperture adds its own background hits, so the table holds for
one aperture. With two to four apertures enabled, software sets the
thresholds that the performance analysis (Marker correlation) gives for that
number at its stated background per aperture.

.. list-table::
   :header-rows: 1

   * - M
     - ``ACQ_THR``
     - ``LOCK_THR``
   * - 16
     - 16
     - 13
   * - 32
     - 14
     - 10
   * - 64
     - 12
     - 9
   * - 128
     - 11
     - 8

``LOSS_COUNT`` (reset value 3) consecutive misses at the expected position
drop lock, and a miss behind a hit that LOCK kept drops it at once (Slips).

Sync states
===========

.. list-table::
   :header-rows: 1

   * - state
     - behaviour
   * - SEARCH
     - The correlator runs at every beat. A hit at ``ACQ_THR`` enters
       VERIFY at that position, and the codeword after the marker is
       taken provisionally.
   * - VERIFY
     - One frame period after the first hit, ``H >= LOCK_THR`` at exactly
       that beat commits the provisional codeword and enters LOCK. A miss
       discards the provisional codeword without a record and returns to
       SEARCH. A hit at ``ACQ_THR`` at any other beat moves VERIFY to that
       position (see below).
   * - LOCK
     - A marker check at every expected position. A hit keeps LOCK, a miss
       enters FLYWHEEL with one miss counted. Every codeword is accepted.
       A hit at ``ACQ_THR`` after the last beat of a codeword and before the
       expected position enters VERIFY there, and one while a codeword
       fills is kept for the check at the expected position (see Slips).
   * - FLYWHEEL
     - Codewords are still accepted at the old position. A hit at the
       expected position returns to LOCK. ``LOSS_COUNT`` consecutive misses
       return to SEARCH. The correlator keeps running at every beat, and a
       hit at ``ACQ_THR`` at any other position enters VERIFY there.
   * - any
     - A hit that enters VERIFY while a codeword is still filling at the old
       position ends that codeword at once. It is released as failed with
       its sync-lost flag, in its normal order and without a decode, and its
       channel buffer is freed. The provisional codeword then starts. A hit
       completed by the last beat of a codeword at the old position counts
       as one while it fills, so in LOCK it is kept and in FLYWHEEL it ends
       the codeword as above.

The correlator keeps running in VERIFY. A hit at ``ACQ_THR`` at any beat but
the check beat moves VERIFY to its position. The provisional codeword is
discarded without a record, the codeword after the new marker is taken
provisionally, and the new position is checked one frame period after the new
hit. The old check beat is still checked with ``LOCK_THR``, as after an early
hit in LOCK. A hit there confirms the old position, so sync enters LOCK there
with a lock counted, and the provisional codeword of the new position is
discarded. A miss there leaves VERIFY at the new position. While a check of an
old position is pending, after a move or after an early hit in LOCK (Slips), a
hit at ``ACQ_THR`` does not move VERIFY. The old check beat itself never moves
VERIFY, even where it reaches ``ACQ_THR`` and misses ``LOCK_THR``.

A marker that moves again while sync verifies is therefore followed at the
next marker, whatever entered VERIFY. An early one, or one that returns to the
position before an earlier slip, moves VERIFY, and a late one is found in
SEARCH after the miss at the check beat. The hit that enters VERIFY from
FLYWHEEL counts one loss of lock. A move, the check of the old position after
it and a miss at the check beat count no loss, so a re-acquisition in FLYWHEEL
counts exactly one loss however VERIFY ends.

A codeword at the old position starts with the beat after the expected
position. When that beat itself completes a hit that enters VERIFY, no
codeword starts at the old position.

With clean input at acquisition, the first complete codeword after the first
complete marker is decoded, and lock is declared at the second complete
marker.

The lock-regain time is counted in slot beats from the first beat of the first
complete marker of clean input, and clean input is counted in frames from
there. Lock within two codewords of clean input means that lock is declared
(``IRQ_STATUS.LOCK`` set and ``o_irq`` raised when it is enabled) no later
than the last beat of the second complete frame, two frame periods after that
first beat. Beats before the first complete marker are not counted. Clean
input starts with the first beat after an erasure burst, at a slip, or with
the first combined beat after a restart of the combiner (interface
specification, Restart).

Slips
=====

A slip of the slot timing moves every later marker by the same number of
beats, and sync follows it within one frame period. A late marker is missed at
the expected position, which enters FLYWHEEL (SEARCH when ``LOSS_COUNT`` is
1), and is then found at ``ACQ_THR``, which enters VERIFY at the new
position. The codeword that
FLYWHEEL started at the old position in between ends with its sync-lost flag,
unless the slip is a single beat and the hit came at that codeword's first
beat.

An early marker arrives in LOCK before the expected position. A hit at
``ACQ_THR`` after the last beat of a codeword enters VERIFY at the new
position at once and takes the codeword after it provisionally, and the
expected position is still checked with ``LOCK_THR``:

* A miss there confirms the new position. VERIFY goes on and counts one loss
  of lock.
* A hit there means the early hit was false. The provisional codeword is
  discarded without a record, sync returns to LOCK at the old position
  without a loss or a lock counted, and the codeword at the old position
  starts as usual.

A marker that comes as many beats early as the marker is long, or more,
completes its hit while a codeword fills, that is on a beat at a codeword
position of the old frame, whether or not that codeword is taken. The codeword
fills on, and sync keeps the position of the hit, the last one when several
come before the expected position. A hit between that codeword and the
expected position is acted on at once, as above, and drops the kept position.
A hit at the expected position keeps LOCK there and drops the kept position.
A miss there enters VERIFY at the kept position with one loss of lock counted,
and the miss is not counted toward ``LOSS_COUNT``. VERIFY then checks the next
marker one frame period after the kept hit, and ``MARKER_BEAT`` takes the kept
marker when VERIFY is entered. No codeword starts at the old position after
that miss. The codeword that filled at the old position is accepted and
decoded as usual. The codeword behind the kept marker is not taken, because it
started before sync entered VERIFY there, so the first codeword taken at the
new position is the one behind the marker that VERIFY checks, which is
committed in LOCK as any codeword there.

For a late and a short early slip, the codeword after the first marker at the
new position is committed at the marker after it, so the first complete
codeword of clean input after the slip is decoded, as in acquisition. Without
a false hit, lock is declared after every slip one frame period after the
first hit at the new position that sync acts on or keeps.

An early hit keeps the new position only when the expected marker is missed
as well, so a false hit at ``ACQ_THR`` in LOCK never ends an accepted codeword
and costs nothing when the expected marker is there. The discarded
provisional codeword gives its channel buffer and its place among the waiting
codewords back at once, so the codeword at the old position is stored as
usual. A false kept hit followed by a miss at the expected position, such as
an erasure burst over the marker, enters VERIFY at the false position without
the hysteresis of ``LOSS_COUNT``. The codeword behind the missed marker is
then not taken, and sync follows the true marker again as after a slip.

A false hit at ``ACQ_THR`` in VERIFY moves VERIFY and discards the provisional
codeword, which is not decoded. When the position that VERIFY checked is true,
its marker is still checked at the old check beat, so lock is declared there as
without the false hit and the codeword after that marker is accepted. When that
position was false as well, VERIFY stays at the new position until its own
check, up to one frame period longer than without the hit. A false hit in
VERIFY counts no loss and never ends an accepted codeword. At the reset
thresholds a false hit at ``ACQ_THR``, in LOCK or in VERIFY, comes in fewer
than one frame in a million at ``Kb = 0.01`` (performance analysis,
Thresholds).

Channel metric
**************

The channel metric of a slot is the log-likelihood ratio of a pulse in that
slot against no pulse in the symbol, summed over the apertures. Apertures see
independent photon counts, so their ratios add, and each aperture enters with
its own scale and erasure metric.

Partial statistics
==================

The pair metric of slot ``j`` sums the counts of the apertures that observed
it, each times its own scale:

``m(j) = usat_12(sum of count_a(j) * SCALE_a over the apertures a in which j is not erased)``

The compressor reduces every PPM symbol to

* up to ``NZ_MAX`` pairs (slot, ``m``): among the slots that fired in at least
  one aperture, those with the largest ``m(j)``, ties going to the lower slot.
  The pairs are stored by ``m`` descending and then slot ascending. Unused
  pairs are (0, 0). No two used pairs of a symbol name the same slot;
* one erasure span for each aperture ``a``: a valid bit and the first and last
  slot of the symbol that are erased in ``a`` (both 0 when the span is not
  valid). A span that covers the whole symbol (first 0 and last ``M - 1``) is
  dropped, and its valid bit is 0;
* an overflow flag, set when more than ``NZ_MAX`` slots fired.

Erasures never use a pair, so they never cause an overflow. A slot that fired
in one aperture and is erased in another takes its pair metric from the
apertures that observed it. A slot that fired only in apertures whose scale is
0 is eligible for a pair with ``m`` = 0 and counts toward the overflow. A
codeword with at least one overflowed symbol is decoded normally and reported
failed with its overflow flag.

Slot metric
===========

The channel metric of slot ``j`` of a symbol, in units of 1/8, is

``ch(j) = usat_12(p(j) + sum of E_a over the apertures a whose span is valid and holds j)``

where ``p(j)`` is ``m(j)`` when ``j`` is the slot of a stored pair and 0
otherwise, and a span holds ``j`` when ``first <= j <= last``.

``SCALE_a`` is the unsigned 8-bit LLR scale of aperture ``a`` with 3 fraction
bits, and ``E_a`` is its unsigned 12-bit erasure metric with 3 fraction bits.
Both belong to the codeword's job. For a signal of ``Ks_a`` and a background
of ``Kb_a`` photons per slot on aperture ``a``, software sets
``SCALE_a = round(8 ln(1 + Ks_a / Kb_a))``, limited to 255, and
``E_a = round(8 Ks_a)``, limited to 4,095. Each aperture's scale is its own
likelihood weight, so a weak aperture counts for less without any further
weighting.

An observed slot with count ``k`` contributes ``k ln(1 + Ks_a / Kb_a)`` in
aperture ``a``. An erased slot carries no observation, so its likelihood ratio
against the observed slots is that of a slot whose count is unknown. The term
``-Ks_a`` that every slot shares has been dropped from all of them, which
leaves ``Ks_a`` on a slot erased in ``a``. The metric is exact, apart from
rounding, saturation and the fired slots left without a pair, when every aperture has at most one contiguous run of
erased slots in a symbol. Dead time and saturation produce such runs.

Two bursts in one aperture
==========================

When aperture ``a`` has two separate runs of erased slots in one symbol, its
span also holds the observed slots between them. Such a slot keeps its pair
metric, which includes its own count in ``a``, and gets ``E_a`` as well. An
observed empty slot between the runs gets ``E_a``. The rule needs no second
pass over the symbol.

Its cost is an excess of ``E_a`` (about ``Ks_a`` photons) on every observed
slot between the two runs, which then looks more likely to hold the pulse
than the likelihood says. A span that overrides the counts inside it, the
rule this one replaces, gave the empty slots between the runs the same excess
and dropped the counts of the fired ones as well, so that a fired slot there
looked no different from an empty one. The present rule keeps that
difference.

As an example, take M = 16 with two apertures, ``SCALE_0`` = 24, ``E_0`` = 40,
``SCALE_1`` = 16 and ``E_1`` = 24. Aperture 0 counts 1 in slots 3 and 11 and
has slots 4 to 8 and 12 to 15 erased, so its span is 4 to 15. Aperture 1
counts 1 in slot 6 and 2 in slot 11 and has slots 0 and 1 erased, so its span
is 0 to 1. Slots 3, 6 and 11 fired, with ``m(3)`` = 24, ``m(6)`` = 16
(aperture 0 is erased there) and ``m(11)`` = 24 + 32 = 56. The pairs are
(11, 56), (3, 24), (6, 16) and (0, 0), and the symbol does not overflow.

.. list-table::
   :header-rows: 1

   * - slots
     - ``p(j)``
     - spans holding ``j``
     - ``ch(j)``
     - exact
   * - 0, 1
     - 0
     - aperture 1
     - 24
     - 24
   * - 2
     - 0
     -
     - 0
     - 0
   * - 3
     - 24
     -
     - 24
     - 24
   * - 4, 5, 7, 8
     - 0
     - aperture 0
     - 40
     - 40
   * - 6
     - 16
     - aperture 0
     - 56
     - 56
   * - 9, 10
     - 0
     - aperture 0
     - 40
     - 0
   * - 11
     - 56
     - aperture 0
     - 96
     - 56
   * - 12 to 15
     - 0
     - aperture 0
     - 40
     - 40

Slots 9 to 11 lie between the two runs of aperture 0 and carry the excess of
40. Slot 11 still stands 56 above slots 9 and 10, as in the exact metric.

Spans over the whole symbol
===========================

A span from slot 0 to slot ``M - 1`` would add ``E_a`` to every slot. Such a
span comes from a fully erased symbol, and also from two runs at the two ends
of a symbol, whose observed slots between the runs get ``E_a`` under the rule
above anyway. The decoder is blind to a constant ``c`` added to every slot of
one symbol: ``maxstar(x + c, y + c) = maxstar(x, y) + c`` exactly, because the
table depends only on the difference, so every gamma and super gamma of the
symbol moves by ``c``. The recursions keep only the differences ``dA`` and
``dB``, and an extrinsic is the difference of two trees over the same symbol,
so the alpha and beta differences, the extrinsics and the decisions are the
same bit for bit with the span dropped. This holds as long as no slot of the
symbol would reach the saturation of ``ch`` with the span kept. The definition
drops the span in every case, so the model and the RTL agree either way. With
one aperture, a fully erased symbol has ``ch`` = 0 on every slot, where a span
kept would give ``E_0`` on every slot, and both decode alike.

Fixed-point decoder
*******************

Formats
=======

Every metric is an integer in units of 1/8 (3 fraction bits).

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - rule
   * - count
     - 4 bits unsigned
     - saturated at 15 by the detector
   * - ``SCALE_a``
     - 8 bits unsigned
     - per job and aperture
   * - ``E_a``
     - 12 bits unsigned
     - per job and aperture
   * - pair metric ``m`` and channel metric ``ch``
     - 12 bits unsigned
     - ``usat_12`` as defined above
   * - extrinsic and prior LLR
     - ``LLR_W`` bits signed (default 7)
     - ``sat_LLR_W`` when written to the extrinsic memory
   * - alpha and beta
     - ``SM_W`` bits signed (default 8)
     - differences to state 0, ``sat_SM_W`` after every step
   * - gammas, super gammas, sums, APP
     - exact integers
     - never saturated

``SM_W = 8`` gives alpha and beta five integer bits and a range of 127/8.
The reference design's clipping at ``w = 5`` and ``p = 3`` is read as five
integer bits. With only five bits in all (range 15/8) the outer metrics of a
long run of ones saturate together, and with full-scale priors the outer
extrinsics of the c1 bits of such a run collapse to 0.

Let ``SAT = 2^(SM_W-1) - 1``. A known state is written as ``-SAT`` on every
other state, and an unknown state as 0 on every state.

Maxstar
=======

``maxstar(a, b) = max(a, b) + LUT[|a - b|]`` with the 21-entry table, for
``d = 0 .. 20``,

6 5 5 4 4 3 3 3 3 2 2 2 2 1 1 1 1 1 1 1 1

and 0 for ``d >= 21``. The table is the definition. Its entries are
``round(8 ln(1 + exp(-d/8)))``, which would give 1 at ``d = 21``.

A maxstar tree over an ordered list of ``2^k`` values reduces adjacent pairs
level by level: level 1 forms ``maxstar(v_0, v_1)``, ``maxstar(v_2, v_3)``
and so on, and the next level does the same with those results. Maxstar is
not associative with the table, so the leaf order below is part of the
definition.

Inner SISO
==========

Edges
-----

The inner trellis has two states. From state ``s``, input word ``U`` (the
integer of ``u_0 .. u_(m-1)``) leads to state ``s xor parity(U)`` through the
slot with label ``A(s, U)``. There are ``M`` edges from each state and
``M / 2`` parallel edges for each of the four state pairs.

The gamma of edge ``(s, U)`` of symbol ``k`` is

``G(s, U) = ch(slot(A(s, U))) + sum of L_i over i with u_i = 1``

where ``L_i`` is the prior of inner bit ``mk + i``. The first inner pass of a
codeword uses ``L_i = 0`` whatever the extrinsic memory holds.

The super gamma ``SG(s, s')`` is the maxstar tree over the gammas of the
``M / 2`` edges from ``s`` with ``parity(U) = s xor s'``, in ascending ``U``.

Recursions
----------

Alpha and beta are kept as one difference each, ``dA = alpha(1) - alpha(0)``
and ``dB = beta(1) - beta(0)``. With state 0 at zero:

* ``a0 = maxstar(SG(0,0), dA + SG(1,0))``,
  ``a1 = maxstar(SG(0,1), dA + SG(1,1))``,
  ``dA' = sat_SM_W(a1 - a0)`` is the difference after the symbol;
* ``b0 = maxstar(SG(0,0), SG(0,1) + dB')``,
  ``b1 = maxstar(SG(1,0), SG(1,1) + dB')``,
  ``dB = sat_SM_W(b1 - b0)`` is the difference before the symbol, from
  ``dB'`` after it.

Extrinsics
----------

For the edge ``(s, U)`` of symbol ``k``, let
``V(s, U) = alpha_k(s) + G(s, U) + beta_(k+1)(s xor parity(U))`` with
``alpha(0) = beta(0) = 0``. For bit ``i``, ``P_i(b)`` is the maxstar tree over
the ``M`` values ``V(s, U)`` with ``u_i = b``, in ascending ``U`` and, for
each ``U``, state 0 before state 1. The extrinsic written for inner bit
``mk + i`` is

``sat_LLR_W(P_i(1) - P_i(0) - L_i)``.

Outer SISO
==========

Edges and gammas
----------------

Each outer step has eight edges, from state ``S`` with input ``u`` to state
``2u + (S >> 1)``, with outputs ``c0`` and ``c1`` as defined above. The
gamma of an edge is ``c0 * L(c0) + c1 * L(c1)``, with the priors of the two
coded bits of the step read from the extrinsic memory. A punctured ``c0`` has
prior 0.

Recursions
----------

Alpha and beta are kept as three differences ``d_S = metric(S) - metric(0)``
for ``S = 1, 2, 3``. Forward, each new state takes the maxstar of its two
incoming edges (maxstar is symmetric, so their order does not matter), then
every state subtracts the new state 0 value, and the three differences are
saturated to ``SM_W``. Backward is the same with outgoing edges.

Extrinsics and decisions
------------------------

With ``V(e) = alpha_t(S) + gamma_t(e) + beta_(t+1)(S')`` for the eight edges
``e`` in the order ``S = 0 .. 3`` and, for each ``S``, ``u = 0`` before
``u = 1``:

* for each coded bit ``c`` of the step that is not punctured,
  ``sat_LLR_W(P_c(1) - P_c(0) - L(c))``, where ``P_c(b)`` is the maxstar tree
  over the four ``V(e)`` with ``c = b`` in that order;
* the decision on ``u_t`` is 1 exactly when ``P_u(1) - P_u(0) > 0``, with
  ``P_u`` formed the same way. A zero APP decides 0.

Segments and windows
====================

Each pass splits its trellis into segments that advance in lockstep, and each
segment into windows of ``WIN_LEN`` steps (32) from its start. The last window
of a segment may be shorter.

.. list-table::
   :header-rows: 1

   * - SISO
     - mode
     - segments
     - steps per segment
   * - inner
     - M = 16, 32, 64
     - ``64 / M``
     - ``S * M / 64`` (945, 1,512, 2,520)
   * - inner
     - M = 128
     - 1
     - 2,160
   * - outer
     - rate 1/2, 2/3
     - ``N_OUTER``
     - ``L = ceil(T / N_OUTER)``, the last segment ``T - (N_OUTER - 1) L``

At rate 1/2 with 16 engines ``L`` is 473 and the last engine has 465 steps. At
rate 2/3 ``L`` is even at every legal ``N_OUTER``, so step pairs never straddle
segments.

Alpha runs forward through a segment without a break. Beta runs backward over
each window from its end. The initial values are:

.. list-table::
   :header-rows: 1

   * - value
     - source
   * - alpha at the trellis start
     - state 0 known
   * - alpha at the start of any other segment
     - the alpha at that position from the previous pass of the same SISO on
       this codeword, 0 at the first pass
   * - beta at a window end inside a segment
     - the beta at that position from the previous pass, 0 at the first pass
   * - beta at a segment end that is not the trellis end
     - the beta at that position from the current pass, computed by the next
       segment's first window
   * - inner beta at the codeword end
     - 0 (unknown state)
   * - outer beta at the trellis end
     - state 0 known

"Previous pass" means the last pass of the same SISO on the same codeword,
which is one iteration earlier. A position's alpha is the value that the
forward recursion of the segment ending there reached, and its beta is the
value that the backward recursion of the window starting there reached. The boundary values
are kept per extrinsic-memory slot.

Iterations and stopping
=======================

An iteration is an inner pass followed by an outer pass. After every outer
pass the CRC of the decisions is checked. The codeword stops

* after an outer pass whose CRC passes, when early stopping is on for its
  job;
* after the outer pass of the job's iteration limit (1 to 16);
* at once on a double-bit ECC error in its channel buffer or extrinsic memory,
  on abort of its job or on its watchdog, which cancel a pass in progress.

The record reports the iterations used (outer passes completed) and the CRC
result of the last completed outer pass. A codeword is good only when that
CRC passed, no symbol overflowed, no double-bit error was seen and it was not
cancelled. Its decisions are those of the last completed outer pass. A
codeword whose outer pass was cancelled delivers no decisions, because its
decision buffer then holds a mix of two passes, and its record has no frame
bytes.

Extrinsic memory layout
***********************

One codeword slot holds the 15,120 LLRs in inner order. Inner position ``y``
is in bank ``y mod B`` at address ``y div B``. ``B`` is 16, or 48 when
``N_OUTER = 16``. A pass reads each entry before it writes it, and the next
pass on a slot starts only after the last write of the previous one has
retired.

Per cycle the inner side accesses the bits of one symbol of each segment and
the outer side the coded bits of one step of each engine. These sets always
fall into distinct banks:

* inner, M = 16: ``y = 3780t + 4k + i`` covers all 16 residues; M = 32:
  ``y = 7560t + 5k + i`` gives two runs of five, eight apart; M = 64 and 128:
  consecutive positions;
* outer, rate 1/2: ``x = 2 L e + 2j + d``; rate 2/3: ``x = (3 L / 2) e + 3q + d``
  with the one or two coded bits of the current step.

The test suite checks the bijection and every access set exhaustively for
every M, both rates and ``N_OUTER = 4, 8, 16``.

Parameters
**********

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal
     - tested
   * - ``NZ_MAX``
     - 4
     - 2 to 8
     - 2 to 8
   * - ``N_APERTURE``
     - 4
     - 1 to 4
     - 1, 2 and 4
   * - ``LLR_W``
     - 7
     - 5 to 8
     - 5 to 8
   * - ``SM_W``
     - 8
     - 5 to 10
     - 5, 8 and 10
   * - ``N_OUTER``
     - 8
     - 4, 8, 16
     - 4, 8, 16
   * - ``WIN_LEN``
     - 32
     - 32
     - 32

One build ships, with the defaults. The fixed-point loss of the performance
analysis is measured at ``LLR_W`` = 7 only. The other widths are built and
tested for bit exactness against the model, and their loss is not measured. The build with ``N_OUTER = 16`` uses 48
banks of flops and is a test configuration.
