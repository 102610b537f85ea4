Alpheratz-SCPPM interface specification
#######################################

Alpheratz-SCPPM (top module ``apz_scppm``) decodes codewords from the slot
streams of its apertures, which it combines slot by slot, and writes the
decoded frames with a status record each into a ring in memory. It also
encodes user frames into a slot stream, which leaves the block or, in
loopback, feeds its own decoder. Software controls it through APB4
registers. The code, the slot stream format and the decoder arithmetic are
defined in the code and decoder specification. This document specifies what is
seen at the ports and in the registers.

Everything runs on one clock, ``i_clk`` (533 MHz). There is no clock crossing.
Every reset is synchronous and active low.

Ports
*****

``apz_scppm`` has one parameter, ``N_APERTURE``, the number of aperture inputs
(code and decoder specification, Parameters). Aperture ``a`` takes bits
``64a + 63 .. 64a`` of ``i_ap_tdata``, bits ``32a + 31 .. 32a`` of
``i_ap_tuser`` and bit ``a`` of ``i_ap_tvalid`` and ``o_ap_tready``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock of every port and register
   * - ``i_rst_n``
     - in
     - 1
     - hard reset, synchronous, active low
   * - ``i_ap_tvalid``
     - in
     - ``N_APERTURE``
     - aperture beat valid
   * - ``o_ap_tready``
     - out
     - ``N_APERTURE``
     - aperture input ready, every bit high whenever the datapath is out of
       reset
   * - ``i_ap_tdata``
     - in
     - 64 per aperture
     - 16 slot counts, lane ``i`` in bits ``4i+3 .. 4i`` of the aperture's word
   * - ``i_ap_tuser``
     - in
     - 32 per aperture
     - bits 15..0 the erasure mask, bit ``i`` marking lane ``i`` erased, and
       bits 31..16 the beat number
   * - ``i_data_tvalid``
     - in
     - 1
     - user frame beat valid
   * - ``o_data_tready``
     - out
     - 1
     - user frame beat ready
   * - ``i_data_tdata``
     - in
     - 64
     - eight user bytes, byte ``k`` of the beat in bits ``8k+7 .. 8k``
   * - ``i_data_tkeep``
     - in
     - 8
     - byte ``k`` present
   * - ``i_data_tlast``
     - in
     - 1
     - last beat of a user frame
   * - ``o_tx_tvalid``
     - out
     - 1
     - encoded slot beat valid
   * - ``i_tx_tready``
     - in
     - 1
     - encoded slot beat ready
   * - ``o_tx_tdata``
     - out
     - 64
     - 16 slot counts, same lane order as the aperture inputs
   * - ``o_tx_tlast``
     - out
     - 1
     - last beat of a codeword
   * - ``o_m_awvalid``
     - out
     - 1
     - AXI4 write address valid
   * - ``i_m_awready``
     - in
     - 1
     - write address ready
   * - ``o_m_awaddr``
     - out
     - 40
     - burst start address, 16-byte aligned
   * - ``o_m_awlen``
     - out
     - 8
     - beats minus one, 0 to 15
   * - ``o_m_awsize``
     - out
     - 3
     - always 4 (16 bytes a beat)
   * - ``o_m_awburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``o_m_awid``
     - out
     - 4
     - always 0
   * - ``o_m_awcache``
     - out
     - 4
     - always 0011 (normal, non-cacheable, bufferable)
   * - ``o_m_awprot``
     - out
     - 3
     - always 000 (unprivileged, secure, data)
   * - ``o_m_wvalid``
     - out
     - 1
     - write data valid
   * - ``i_m_wready``
     - in
     - 1
     - write data ready
   * - ``o_m_wdata``
     - out
     - 128
     - write data, byte ``k`` in bits ``8k+7 .. 8k``
   * - ``o_m_wstrb``
     - out
     - 16
     - byte strobes
   * - ``o_m_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``i_m_bvalid``
     - in
     - 1
     - write response valid
   * - ``o_m_bready``
     - out
     - 1
     - write response ready, high in every cycle out of the hard reset
   * - ``i_m_bresp``
     - in
     - 2
     - write response, OKAY (0) or an error
   * - ``i_m_bid``
     - in
     - 4
     - response id, expected 0 and not checked
   * - ``i_apb_psel``
     - in
     - 1
     - APB select
   * - ``i_apb_penable``
     - in
     - 1
     - APB access phase
   * - ``i_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address, bits 1 and 0 ignored
   * - ``i_apb_pwdata``
     - in
     - 32
     - write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``i_apb_pprot``
     - in
     - 3
     - ignored
   * - ``o_apb_pready``
     - out
     - 1
     - low from the first clock edge that samples ``i_rst_n`` low up to the
       first edge that samples it high, high otherwise (no wait states)
   * - ``o_apb_prdata``
     - out
     - 32
     - read data in the access phase of a read, else 0
   * - ``o_apb_pslverr``
     - out
     - 1
     - error response in the access phase, else 0
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while an enabled interrupt status bit is set

Resets
******

The hard reset (``i_rst_n`` low) resets every flip-flop of the block, so every
register takes the reset value given in the register map, the job queue is
empty, the next sequence number and the oldest unreported sequence number are
0 and the ring write index is 0. The register block completes an APB access
in the first cycle after ``i_rst_n`` is sampled high.

The soft reset is requested by software through ``CTRL.SOFT_RESET``. It resets
every datapath unit (aperture combiner, ingest and sync, compressor, channel
store, both SISOs, interleaver, iteration controller, encoder, and the frame
and burst state of the output DMA). It keeps the registers and their
settings, the job queue, the error counters, the interrupt status, the ring
pointers, the next sequence number, the oldest unreported sequence number and
the count of outstanding write responses. The datapath reset (internal signal ``dp_rst_n``) is low
during the hard reset and during the soft-reset hold below, so the datapath
leaves a hard reset in the same cycle as the register block.

No port accepts a transfer while the logic behind it is in reset.
``o_ap_tready`` and ``o_data_tready`` are low while the datapath reset is
asserted. With ``ENC_CTRL.ENABLE`` at 1, ``o_data_tready`` is high in the
first cycle after the datapath reset. ``o_ap_tready`` and ``o_m_bready``
follow ``i_rst_n`` without a register, and ``o_data_tready`` is gated by it.
They are therefore low from the cycle in which ``i_rst_n`` is driven low,
``o_ap_tready`` and ``o_m_bready`` are high in the cycle in which it is driven
high, and a beat taken at the edge that first samples it high is handled.
``PREADY`` is low from the first clock edge that samples ``i_rst_n`` low until
the first edge that samples it high, so it is high again in the first cycle
after the reset. The encoder offers no new beat on ``o_tx`` from cycle
``A + 2``, with ``A`` the access phase of the ``CTRL.SOFT_RESET`` write, until
the soft reset is complete. The beat on offer in ``A + 1``, which can be a new
one, is held unchanged until it is accepted, even through the datapath reset,
and ``o_tx_tvalid`` is otherwise low. Aperture beats offered while the
datapath reset is asserted are not taken and not counted.

Soft-reset sequence
===================

A soft reset runs these steps in order.

1. The job manager stops codeword acceptance in the cycle after the write to
   ``CTRL.SOFT_RESET``. A codeword committed in the cycle of the write is
   still accepted.
2. One cycle later, with acceptance stopped, the next sequence number is
   captured as ``LOST_UPTO``.
3. The DMA is asked to drain. From cycle ``A + 3``, with ``A`` the access
   phase of the ``CTRL.SOFT_RESET`` write, no new burst starts and every W
   beat first offered has WSTRB cleared. Beats first offered in ``A + 1``
   and ``A + 2`` keep their strobes, unless a halt of the DMA has already
   cleared them. The DMA keeps a raised AWVALID until the address is
   accepted and sends every W beat it owes for the addresses it has raised,
   with WLAST in place. A beat already offered is held
   unchanged until it is accepted. When no AWVALID is raised and no W beat is
   owed it reports drained. BREADY stays high throughout.
4. The datapath reset is asserted for 4 cycles and released.
5. In the first cycle after the release the DMA is given ``LOST_UPTO``. It
   then writes a status record with the ``LOST_RESET`` flag, and no frame
   bytes, for every sequence number from the oldest unreported one up to
   ``LOST_UPTO - 1`` (modulo 2^16), in increasing order, one ring entry
   each, before any other record. From the next cycle on
   ``CTRL.SOFT_RESET`` reads 0, ``IRQ_STATUS.SOFT_DONE`` reads 1 and the
   job queue accepts codewords again.

A write response that returns before the datapath reset is released is handled
as in normal operation, and an error response then halts the DMA and counts
until the soft reset clears the halt. A status write that the drain sent with
any beat's strobes cleared holds no record, so its response commits nothing
and its codeword gets a lost-to-reset record in step 5. Write responses that
are still owed when the reset ends are counted off and discarded as they
arrive, so a late response is never taken for a burst of a later frame. A
response that never arrives keeps its count owed, and only the hard reset
clears it. An address that the interconnect never accepts keeps the soft
reset in step 3 for good, which also needs the hard reset.

The job at the head of the queue ends at the soft reset (``JOB_STATUS``
records the reason), and a queued second job stays and starts when the soft
reset is complete. The encoder discards the rest of a user frame that the soft
reset interrupted. After the reset it takes and drops beats up to and
including the next TLAST, and then encodes the frame after it. A frame whose
TLAST was taken before the soft reset is lost with its codeword, and the next
frame is encoded whole. The combiner restarts as the datapath reset ends (see
`Restart`_), and sync returns to SEARCH, which is not counted as a loss of
lock.

Aperture inputs
***************

The block receives the slot stream through ``N_APERTURE`` apertures, each with
its own detector array, and combines their counts slot by slot. Each of the
``N_APERTURE`` inputs carries 16 slots a beat in the format of the code and
decoder specification, with the erasure mask in TUSER bits 15..0 and the beat
number in bits 31..16. Aperture 0 is the aperture of one-aperture operation.

The beat number is the front end's common slot timebase. The time-tagger
array stamps every beat of every aperture with it, and it rises by one a beat,
modulo 2^16. Beats of different apertures with one number hold slots detected
at the same time, so beats are paired by number and never by the cycle in
which they arrive. Each aperture may deliver its beats earlier or later than
the others and with gaps of its own.

An input takes a beat in every cycle in which its TVALID is high and the
datapath is out of reset. It is never back-pressured, so every bit of
``o_ap_tready`` is high in every such cycle. A cycle with TVALID low carries
nothing. There is no TLAST. Beats of an aperture that ``AP_CTRL`` does not
enable are taken and ignored, and never counted.

Two beat numbers are compared modulo 2^16. ``diff(x, y)`` is ``(x - y) mod
2^16`` read as a signed 16-bit number, and ``x`` is after ``y`` when
``diff(x, y)`` is positive.

.. list-table:: Combiner constants
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - ``AP_SKEW_BEATS``
     - 64
     - beats that an aperture can hold from the next combined beat on (the
       window)
   * - ``AP_FORCE_BEATS``
     - 32
     - lead of an aperture's undelayed number at which a combined beat leaves
       without the apertures that lack it
   * - ``AP_ABSENT_RUN``
     - 32
     - combined beats in a row at which an aperture is absent that raise
       ``IRQ_STATUS.AP_ABSENT``
   * - ``COMBINE_LAT``
     - 4
     - cycles from the cycle in which a combined beat leaves to the cycle in
       which it reaches the ingest

Aperture combining
******************

Delay
=====

Each aperture has a delay ``D`` of 0 to 511 slots (``AP_DELAY0`` to
``AP_DELAY3``), which absorbs its fixed path offset. The delay makes the
aperture later: combined slot ``t`` takes the aperture's slot ``t - D``. With
``D_BEAT = D div 16`` and ``D_LANE = D mod 16``, an input beat with number
``n`` has the delayed number ``u = (n + D_BEAT) mod 2^16``. Lane ``l`` of
combined beat ``T`` takes, from aperture ``a``,

* for ``l >= D_LANE``, lane ``l - D_LANE`` of the aperture's beat whose delayed
  number is ``T``;
* for ``l < D_LANE``, lane ``16 + l - D_LANE`` of the aperture's beat whose
  delayed number is ``T - 1`` (the previous beat).

A lane whose source beat is missing has count 0 and is erased. After a
restart the previous beat of the first combined beat is missing.

Pairing
=======

For each enabled aperture ``a`` the combiner keeps ``L_a``, the delayed number
of the last beat that the aperture presented since the last restart, and a
buffer of ``AP_SKEW_BEATS`` beats. ``T`` is the number of the next combined
beat. ``T`` and every ``L_a`` are undefined after a restart. A beat of an
enabled aperture with delayed number ``u`` is handled in the cycle in which it
is taken, by these steps in order.

#. When ``T`` is undefined, the beat defines it, ``T = u``. When several
   enabled apertures present a beat in that cycle, ``T`` is the earliest of
   their delayed numbers.
#. When ``L_a`` is defined and ``u`` is not after ``L_a``, the beat is late,
   and ``L_a`` keeps its value.
#. Otherwise ``L_a`` becomes ``u``. The beat is stored when
   ``0 <= diff(u, T) < AP_SKEW_BEATS`` (the window) and the aperture's
   buffer does not already hold a beat with the number ``u``. It is late when
   ``u`` is before ``T``, beyond the window or already held. Numbers that
   jump around the modular circle can come back to a number that is held.

A late beat is discarded and counted.

Leaving
=======

The condition of combined beat ``T`` holds when, for every enabled aperture
``a``, beat ``T`` of ``a`` is stored or ``L_a`` is defined and after ``T``, or
when some enabled aperture has ``diff(L_a - D_BEAT_a, T) >= AP_FORCE_BEATS``.
The second test takes the aperture's last number without its delay, so the
delay is not counted as lead. The condition is evaluated with the beats taken
in that cycle. Beat ``T`` leaves in the first cycle in which its condition
holds and beat ``T - 1`` has left in an earlier cycle, so combined beats leave
one a cycle at most, in increasing order. Beat ``T`` reaches the ingest
``COMBINE_LAT`` cycles after it leaves. With a single enabled aperture, a beat
that arrives in order therefore reaches the ingest ``COMBINE_LAT`` cycles
after it is taken.

An enabled aperture is absent at ``T`` when its beat ``T`` was not stored. Its
lanes of ``T`` then have count 0 and are erased, except the lanes that come
from its beat ``T - 1``. An aperture that is not enabled has count 0 and every
lane erased in every combined beat, and it is never absent. A number that every
enabled aperture lacks becomes a beat with every lane erased, so the combined
beats after a restart carry consecutive numbers from the first ``T`` on and
keep the slot timing. While no aperture is enabled no combined beat leaves.

Absent and late beats
=====================

Three events are kept for each aperture:

* late, once for every late beat;
* absent, once for every combined beat that reaches the ingest with the
  aperture absent;
* absent run, once when the aperture has been absent at ``AP_ABSENT_RUN``
  consecutive combined beats since the last restart. A longer run raises it
  no second time, and a beat at which the aperture is present ends the run.

``AP_LATE_CNT0`` to ``AP_LATE_CNT3`` and ``AP_ABSENT_CNT0`` to
``AP_ABSENT_CNT3`` count the late and absent events, and the absent run of any
aperture sets ``IRQ_STATUS.AP_ABSENT``. ``AP_STATUS.ABSENT`` shows the
apertures that were absent at the last combined beat that reached the ingest.
A late beat taken in cycle ``c`` shows in its counter from cycle
``c + COMBINE_LAT + 2`` at the latest, unless a datapath reset discards it
(see `Restart`_). An absence shows in its counter, in ``AP_STATUS`` and in
``IRQ_STATUS`` from the second cycle after its combined beat reaches the
ingest at the latest. The combiner counts whether or not ``CTRL.LOOPBACK`` is
set.

The status record of a codeword lists in ``ABSENT`` the apertures that were
absent at one or more of its beats, from the beat after the marker to the last
beat of the codeword.

Limits
======

The combiner waits for a missing beat only until an enabled aperture presents
an undelayed number ``AP_FORCE_BEATS`` past it. For no aperture to be absent in
normal operation, every enabled aperture must present its beat ``T`` no later
than the cycle in which another presents the undelayed number
``T + AP_FORCE_BEATS``. Arrival skew is counted on the numbers as stamped. An
aperture that presents number ``n + 32`` no earlier than the cycle in which
another presents ``n`` arrives at most 32 beats ahead of it, and up to 32 beats
of arrival skew meet the condition whatever the delays, because the delays do
not count as lead. An aperture delayed by 31 whole beats that arrives 32 beats
ahead of an aperture of delay 0 holds delayed numbers up to ``T + 63``, the
last entry of the window, so the buffer holds the largest delay and the
largest arrival skew together. A wrong delay shifts an aperture's slots
against the others' but, within that skew, makes no beat absent or late.

An aperture whose undelayed numbers run ``AP_FORCE_BEATS`` or more past a beat
that another aperture lacks, through arrival skew or a corrupted number, makes
the combined beats leave without the other aperture. The other aperture is
then absent and its beats late for as long as the lead lasts.

An aperture that loses beats jumps forward in its numbers and is absent at
the numbers it lost. After a jump back, its beats are late until its numbers
pass the last one it presented. Combined beats leave one a cycle at most, so
numbers that jump forward without a matching gap in TVALID leave the combined
stream behind by the jump, and it catches up only in cycles without new beats.
A beat that arrives ``AP_SKEW_BEATS`` or more numbers past ``T`` meanwhile is
late.

Restart
=======

The combiner restarts

* at every write to ``AP_CTRL``, whatever its data and ``PSTRB``, in cycle
  ``R = A + 1``, where ``A`` is the access phase of the write;
* as the hard reset ends, and as the datapath reset of a soft reset ends.

At a write of ``AP_CTRL`` the beats taken up to cycle ``R`` are handled with
the configuration before the restart, and combined beats that leave up to
``R`` still reach the ingest, up to cycle ``R + COMBINE_LAT``. At the end of
cycle ``R`` the combiner discards every beat it holds and every combined beat
that has not left, makes ``T`` and every ``L_a`` undefined, drops the previous
beats and ends every absent run. It takes the enable mask of ``AP_CTRL`` and
the delays of ``AP_DELAY0`` to ``AP_DELAY3`` as they are in cycle ``R``, so a
write of ``AP_DELAY`` takes effect at the next restart. Beats taken from
``R + 1`` on are handled with the new configuration, and its first combined
beat reaches the ingest in ``R + 1 + COMBINE_LAT`` or later. ``AP_STATUS`` and
``MARKER_BEAT`` read 0 once the last combined beat of the old configuration
has reached the ingest, until new combined beats and hits set them.

A hard or soft reset discards everything that the combiner holds, as a
restart does, and every combined beat that would reach the ingest in a cycle
of the datapath reset or later, with its absent and absent run events. The
beats taken in the ``COMBINE_LAT - 1`` cycles before the first cycle of the
datapath reset are discarded with the rest, and a late beat among them raises
no late event. A late beat taken earlier is counted. After the reset the
combiner starts with the values that ``AP_CTRL`` and ``AP_DELAY`` hold in the
last cycle of the reset, and the beat taken in the first cycle after the reset
is handled with them.

The ingest acts on the restart of an ``AP_CTRL`` write in cycle
``R + COMBINE_LAT + 1``, after the last combined beat of the old configuration.
It acts as at a switch of ``CTRL.LOOPBACK`` (see `Slot input`_). Sync restarts
in SEARCH, which is not counted as a loss of lock and does not set
``IRQ_STATUS.LOSS``, and the correlation starts with the first combined beat
of the new configuration. A codeword whose first beat was checked before that
cycle is filling, and it is accepted and reported failed with ``SYNC_LOST``
without a decode. A provisional codeword that is committed no later than that
cycle is accepted and decoded normally, and a later one is discarded without
a record and takes no sequence number. In loopback an ``AP_CTRL`` write
restarts the combiner alone and leaves sync and the encoder's codewords as
they are.

Alignment
=========

``MARKER_BEAT.BEAT`` holds the number of the combined beat on which a marker
starts (its first beat). It is written at every hit that sync acts on, that
is a hit at ``ACQ_THR`` that enters VERIFY or moves it and a hit at
``LOCK_THR`` at the expected position, in the cycle in which ``STATUS.SYNC``
shows the state that follows the hit, and ``MARKER_BEAT.VALID`` is set with
it. A hit that LOCK keeps while a codeword fills is written when the miss at
the expected position enters VERIFY at its position, in the cycle in which
``STATUS.SYNC`` shows VERIFY. Hits on the
encoder's stream in loopback leave it as it is.

Software aligns the apertures when their front ends start and whenever a path
offset changes. It needs clean signal on every aperture and a job of the
link's M at the head of the queue, or pushed last, so that sync searches at
that order.

#. For each aperture ``a`` in turn, with every other aperture disabled, and for
   ``s`` from 0 to 15 in turn, software writes ``s`` to ``AP_DELAYa`` and then
   ``1 << a`` to ``AP_CTRL``, and waits up to three frame periods for
   ``STATUS.SYNC`` to read LOCK. The first ``s`` that locks is the aperture's
   lane shift ``s_a``, with which its symbols start on lane 0 of the combined
   beat. Software then reads ``MARKER_BEAT.BEAT`` as ``n_a`` and notes the
   time of the read on its own timer.
#. For every aperture it forms ``d_a = n_a - n_0`` in beats, unwrapped as
   below, and reduces it modulo the frame period ``P`` (code and decoder
   specification, Slot stream and marker) into ``-P/2 <= d_a < P/2``.
#. With ``d_max`` the largest ``d_a``, it writes
   ``D_a = 16 (d_max - d_a) + s_a`` to ``AP_DELAYa`` for every aperture,
   sets the sync thresholds for the number of apertures (code and decoder
   specification, Correlation metric) and enables the apertures with one
   ``AP_CTRL`` write.

The marker of every aperture then starts on lane 0 of one combined beat. Every
``d_max - d_a`` must be 31 or less for ``D_a`` to fit the delay field, and the
limits above apply to the delays found.

``MARKER_BEAT`` holds 16 bits, and two readings are at least one restart
apart, so the readings give ``d_a`` only modulo 2^16. Software adds the
multiple of 2^16 that brings ``d_a`` closest to the time between the two reads,
counted in beats of the link. While sync is in LOCK the last check at the
expected position was a hit, so the marker whose number a read returns
started at least one marker and less than one frame period and one marker
before the read. The lags of two reads therefore differ by less than ``P``,
and the result is exact when software's timing error stays below
``2^15 - P`` beats.

Slot input
**********

The ingest takes the combined stream, one combined beat in every cycle in
which one reaches it (see `Leaving`_), or in loopback the encoder's stream. In
this section a beat is taken in the cycle in which it reaches the ingest. A
cycle without a beat advances no slot timing. An erased slot contributes
nothing to the marker correlation, whatever its count, and is decoded with
the erasure metric of its aperture. Codeword timing comes from the marker.

The ingest searches for the marker of the PPM order of the job at the head of
the queue (or of the last job, when the queue is empty). Before the first push
after the hard reset it searches at M = 16, the reset value of
``JOB_CFG.MODE``. Sync follows the states of the code and decoder
specification. Every marker check uses the acquisition and lock thresholds of
the PPM order that sync searches or tracks at that beat (``SYNC_ACQ`` and
``SYNC_LOCK``) and the loss count in ``SYNC_CFG``. A codeword is accepted only
while a job is active and accepting (see `Jobs`_). A codeword whose marker
arrives while no channel buffer is free, or while four codewords wait to be
taken by the decoder, is dropped whole. An accepted codeword waits until the
decoder takes it, and a provisional one from the check of its first beat
until it is committed or discarded. A dropped codeword takes no sequence
number and counts once in ``CNT_DROP_CW``, and each of its beats counts in
``CNT_DROP_BEAT``. A dropped codeword that sync stops following before its last
beat, because VERIFY moves or returns to LOCK, because a hit ends it or
because sync restarts, counts the beats up to that point. Codewords that
arrive while no job accepts are neither accepted nor counted.

A codeword is committed, and takes its sequence number, in LOCK and FLYWHEEL
in cycle ``c + 4`` when its first beat (the beat after the last marker beat) is
taken in cycle ``c``. Its first beat is checked for
acceptance in ``c + 3``. The first codeword after a new marker position is
taken provisionally in VERIFY and committed only by the marker after it, in
cycle ``m + 4`` when the last beat of that marker is taken in cycle ``m``. The
codeword behind it is committed no earlier than ``m + 7``, so one whose first
beat directly follows the marker is committed three cycles after its check.
A stream that ends behind such a codeword leaves it without a record, with
``STATUS.SYNC`` at VERIFY, until software sends the next marker of the same M
(normally with the next frame). When VERIFY is entered at a hit that LOCK kept (code and decoder
specification, Slips), there is no provisional codeword, and the first
codeword taken is committed in LOCK.

The channel store holds three codewords, one filling and two decoding, and a
codeword keeps its buffer from its first beat until its decode ends. A
codeword ended by a loss of sync gives its buffer back for the first beat after
the hit, so the provisional codeword behind the hit can be stored in it. It
still counts among the codewords that wait to be taken until the decoder
takes it. A
provisional codeword holds its buffer while it waits for VERIFY. A discarded
one is not accepted. It gives its buffer back at once, to the first beat
directly behind the beat at which it is discarded, and from that beat it no
longer counts among the codewords that wait to be taken. That holds for a
miss in VERIFY, a move of VERIFY to a new marker, the return to LOCK after a
false early hit, and a discard because the job ended, where a first beat
checked from the second cycle after the access phase of the write that ended
the job finds the buffer free and the discarded codeword no longer counted.
The input keeps pace with the decoder when every marker arrives with at most
two buffers held. Software that may not lose codewords paces the source with it, and
``NEXT_SEQ`` less the records written bounds the accepted codewords still
held, to which a provisional codeword adds one. A dropped codeword does not
count toward ``JOB_COUNT``, so the head job takes the next codeword at its
marker position. In FLYWHEEL that codeword can be made of the frames of the
next job's M. It is decoded at the old M and ends the job, and a marker of the
new M inside it is not seen.

A new head job with another M than the one that sync follows restarts sync in
SEARCH at the new M. When a codeword accepted under the old M is filling at
that time, it fills to its last beat at the old M and is decoded normally, and
the search at the new M starts with the beat after it, so a marker of the new
M that directly follows it is found. This holds whenever the new job is at the
head no later than the cycle after the last beat of that codeword is taken,
which is always the case for jobs queued back to back. Otherwise sync restarts
at once. A provisional codeword is then discarded without a record, and a
marker is found only when its first beat is taken after the new job reached
the head. A restart for a new M is not counted as a loss of lock. A head job
of the same M leaves sync as it is.

The thresholds are not part of a job. Software sets them once for every
order, and jobs of different M then follow each other without a register
write. The reset values are the thresholds of the code and decoder
specification.

In loopback (``CTRL.LOOPBACK`` = 1) the ingest takes the encoder's stream
instead, and the encoder is back-pressured between codewords, and while sync
searches, when no channel buffer is free, so no codeword is dropped. The
encoder's stream is decoded as aperture 0 alone with every other aperture
disabled, so its records have ``ABSENT`` = 0. The combined stream is then
ignored. The aperture inputs stay ready and the combiner keeps running and
counting on them, but the ingest discards its beats without counting them.
``o_tx_tvalid`` stays low. ``CTRL.LOOPBACK`` may only change while the
encoder is idle.

A change of ``CTRL.LOOPBACK`` restarts sync in SEARCH on the newly selected
input, and the correlation starts with the first beat taken from it. A
codeword filling at the switch ends as at a re-acquisition. An accepted one is
reported failed with ``SYNC_LOST`` and without a decode, and a provisional one
is discarded without a record. A provisional codeword that has already passed
VERIFY is accepted. The switch is not counted as a loss of lock.

User frame input and encoded output
***********************************

The encoder takes user frames on the 64-bit input. A frame is 940 bytes at
rate 1/2 or 1,255 bytes at rate 2/3 (``ENC_CTRL.RATE``). User byte ``8n+k`` is
byte ``k`` of beat ``n``, and the first user byte is sent first (its most
significant bit is the first info bit). ``i_data_tkeep`` is all ones on every
beat except the last, where it is contiguous from byte 0 (``0x0F`` for a
940-byte frame and ``0x7F`` for a 1,255-byte frame). ``i_data_tlast`` marks
the last beat. A frame of any other length is encoded padded with zero bytes
or cut after the frame length, and ``CNT_ENC_LEN_ERR`` and
``IRQ_STATUS.ENC_LEN_ERR`` record it. Bytes beyond the frame length are
discarded up to TLAST. ``o_data_tready`` is low while the encoder cannot take
a beat.

A beat contributes the bytes before its first cleared ``i_data_tkeep`` bit, so a
sparse last beat such as ``0xF7`` gives three bytes and a short frame. The
codeword of a frame is released only after the frame's TLAST beat has been
taken, so a frame that runs long delays the slot stream until its tail is
drained. ``CNT_ENC_FRAMES`` and ``CNT_ENC_LEN_ERR`` count once the TLAST beat of the
codeword's slot stream has been accepted, so a frame lost to a soft reset is
not counted.

``ENC_CTRL`` (M, rate, pulse count) is sampled at the first beat of every
frame. With ``ENC_CTRL.ENABLE`` at 0 the encoder takes no new frame, and a
frame already started finishes.

The encoded output sends one frame period of beats per user frame, first the
32 marker symbols and then the codeword. ``o_tx_tlast`` marks the last beat of the
codeword. A pulse slot carries the count ``ENC_CTRL.PULSE`` and every other
slot carries 0. ``o_tx_tvalid`` is low between frames when no user frame is
waiting. A soft reset during the output ends the stream early (see
`Resets`_), so the receiver sees a short frame without TLAST. ``i_tx_tready``
may be low in any cycle, and the encoder then holds its beat. At M = 16 the encoder produces one codeword in 3,780 cycles, so a
frame (3,812 beats) follows the previous one without a gap when frames are
offered back to back and ``i_tx_tready`` stays high.

Jobs
****

Decoder work is organised in jobs. A job gives the PPM order M, the code rate,
the iteration limit (1 to 16), early stopping, an LLR scale and an erasure
metric for every aperture, a codeword count and an 8-bit job id. Software
writes them into ``JOB_CFG``, ``JOB_LLR`` (aperture 0), ``JOB_LLR_AP1`` to
``JOB_LLR_AP3`` and ``JOB_COUNT`` and pushes them with ``JOB_CMD.PUSH``. The queue holds two jobs, the head job, which accepts
codewords, and one waiting job. ``JOB_STATUS.COUNT`` gives the number of jobs
held (0, 1 or 2).

The head job accepts codewords while ``CTRL.ENABLE`` is 1 and no soft reset is
in progress. A write that clears ``CTRL.ENABLE`` stops acceptance and the
start of new records from the cycle after its access phase. A codeword
committed in the access cycle is still accepted, a record started in it raises
its first address at the latest in the next cycle, and sync keeps following
the input. Every accepted codeword takes the next sequence number (16 bits,
wrapping, starting from 0 after the hard reset) and carries the head job's
settings to its status record, so a later job, or a change of the job
registers, never affects a codeword already accepted. The counts of a codeword
are combined with the scales of the job that accepts it. A provisional
codeword is combined while it fills and committed a frame later, with the
scales of the head job at its first beat, which stay in force because the
codeword is discarded when the head job ends or acceptance stops. A job ends in one of
four ways, and the waiting job then becomes the head:

.. list-table::
   :header-rows: 1

   * - end
     - ``JOB_STATUS.LAST_END``
     - when
   * - count
     - 0
     - ``JOB_COUNT`` codewords have been accepted (a count of 0 never ends
       the job this way)
   * - flush
     - 1
     - ``JOB_CMD.FLUSH``. Acceptance stops, and the accepted codewords are
       decoded and reported normally.
   * - abort
     - 2
     - ``JOB_CMD.ABORT`` with ``JOB_CMD.ABORT_JOB`` equal to the head job's
       id. Acceptance stops, and accepted codewords of the job are stopped
       as described below.
   * - soft reset
     - 3
     - a soft reset

Every job end sets ``IRQ_STATUS.JOB_END``. The job manager keeps acceptance
off for at least one cycle between two jobs, and the first codeword of a new
job is the first committed after that.

The decode of a codeword ends in the cycle in which the outer SISO reports
done (``i_out_done`` of the iteration controller) for the pass after which the
stop rules end it, because its CRC passed with early stopping or ``ITERS``
reached the iteration limit. The CRC of that pass is checked a few cycles
later, and the record follows it.

An abort acts on a job id, in the cycle after the access phase of its
``JOB_CMD`` write. ``JOB_CMD.ABORT`` stops every codeword with job id
``ABORT_JOB`` accepted before the abort whose decode has not ended, whether it
is waiting in the channel store, filling or decoding. A decode pass in
progress is cancelled, and a codeword not yet started is reported without a
decode. Such codewords are reported failed with the ``ABORTED`` flag. A
codeword whose decode ended no later than the cycle in which the abort acts
keeps its result and is reported without ``ABORTED``, even when its record is
still waiting for the DMA, because that record may already be offered to the
DMA or be in writing. An abort of an id that is not the head job's still stops the codewords in flight with that id. Codewords of a
later job that reuses the id may also be stopped, so software gives
consecutive jobs distinct ids.

The watchdog counts the cycles from the binding of a codeword to an
extrinsic-memory slot, which precedes its first decode pass. The binding is
the cycle in which the iteration controller takes the codeword from the
channel store (``i_rdy_valid`` and ``o_rdy_ready`` high). A codeword bound in
cycle ``b`` expires in cycle ``b + WDOG_CYCLES + 1`` when its decode has not
ended by then. Its pass is cancelled and it is reported failed with the
``WATCHDOG`` flag. ``WDOG_CYCLES`` = 0 disables the watchdog. When any
cancelled pass (watchdog, abort or double-bit error) is not acknowledged by its SISO within 1,024
cycles, the iteration controller reports it stuck until the next datapath
reset. ``IRQ_STATUS.WDOG_STUCK`` then sets and cannot be cleared while the
condition lasts, and software recovers with a soft reset.

Decoded output
**************

Every accepted codeword yields exactly one status record, in acceptance order
(increasing sequence number). A codeword is reported good only when the CRC
of its decisions passed, no symbol overflowed, no double-bit ECC error was
seen and it was not cancelled.

Ring
====

The DMA writes into a ring of ``RING_ENTRIES`` entries of 2 KiB at
``RING_BASE`` (2 KiB aligned). Entry ``i`` starts at ``RING_BASE + 2048 i``.
``RING_WR_IDX`` is the entry the DMA writes next, and ``RING_RD_IDX`` is the
entry software reads next. Both count from 0 to ``RING_ENTRIES - 1`` and
wrap. The entries from ``RING_RD_IDX`` up to ``RING_WR_IDX - 1`` hold complete
records for software.

The ring is full when ``(RING_WR_IDX + 1) mod RING_ENTRIES`` equals
``RING_RD_IDX``, so at most ``RING_ENTRIES - 1`` entries are unread. A full
ring stalls the DMA before it writes anything into entry ``RING_WR_IDX``.
The stall backs up the decoder. The decision buffers fill, the decoder takes
no new codeword to decode and the ingest drops codewords at their markers.
The decoder still takes a codeword that needs no decode (one ended by a loss
of sync, or one of an aborted job) while it holds fewer than four codewords
whose records the DMA has not yet taken, and its record then waits for the DMA
with the others. The DMA takes one record at a time, so at most five codewords
are taken and not yet reported. No accepted codeword is lost. Software advances ``RING_RD_IDX`` after reading entries and
never moves it past ``RING_WR_IDX``. ``RING_ENTRIES`` is 2 to 65,535. A
``RING_ENTRIES`` below 2, or a ``RING_RD_IDX`` at or above ``RING_ENTRIES``,
is a programming error, and the DMA's behaviour then is not specified.
``RING_BASE`` and ``RING_ENTRIES`` may only change while the ring is empty
(``RING_RD_IDX`` = ``RING_WR_IDX``) and no record is pending, and the new
values apply from the next record. The write index keeps its value, so a new
``RING_ENTRIES`` must be larger than ``RING_WR_IDX``.

An entry holds:

.. list-table::
   :header-rows: 1

   * - offset
     - length
     - content
   * - 0x000
     - 940 or 1,255 bytes
     - the decoded user bytes, in order, when the record has data
   * - 0x7E0
     - 32 bytes
     - the status record

The frame bytes come from the decisions of the codeword's last completed outer
pass. They are written in beats of 16 bytes at offsets 0, 16, 32 and so on:
59 beats at rate 1/2, whose last beat has ``WSTRB = 0x0FFF``, or 79 beats at
rate 2/3, whose last beat has ``WSTRB = 0x007F``. Every other frame beat has
all strobes set. The bursts of a frame are 16 beats long except the last one
(16, 16, 16, 11 or 16, 16, 16, 16, 15). The status record is one 2-beat
burst at offset 0x7E0 with all strobes set, and it is issued only after every
write response of its frame has returned OKAY. A record without data
(``HAS_DATA`` = 0) has no frame beats. No burst crosses a 4 KiB boundary,
because every burst stays within its 2 KiB entry. Bytes of the entry not
listed here are never written.

``RING_WR_IDX`` advances, ``IRQ_STATUS.RECORD`` sets and ``CNT_RECORDS``
counts when the write response of the status record returns OKAY. With that
response accepted in cycle ``b``, ``RING_WR_IDX`` holds the new index from
cycle ``b + 3``, and ``IRQ_STATUS.RECORD`` and ``CNT_RECORDS`` show the record
from cycle ``b + 4``. Software that takes the interrupt therefore always reads
the advanced index.

Status record
=============

Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
     - content
   * - 0x00
     - 2
     - ``SEQ``
     - sequence number
   * - 0x02
     - 1
     - ``JOB``
     - job id
   * - 0x03
     - 1
     - ``MODE``
     - bits 1..0 PPM order (0: M = 16, 1: 32, 2: 64, 3: 128), bit 4 rate
       (0: 1/2, 1: 2/3), bit 5 early stopping enabled
   * - 0x04
     - 1
     - ``ITERS``
     - iterations used (outer passes completed), 0 to 16
   * - 0x05
     - 1
     - ``ITER_LIMIT``
     - the job's iteration limit, 1 to 16
   * - 0x06
     - 2
     - ``OVF_COUNT``
     - number of overflowed symbols, 0 to 3,780
   * - 0x08
     - 4
     - ``FLAGS``
     - see below
   * - 0x0C
     - 2
     - ``LENGTH``
     - frame bytes written: 0, 940 or 1,255
   * - 0x0E
     - 2
     - ``ERASE``
     - the job's erasure metric of aperture 0 (12 bits)
   * - 0x10
     - 1
     - ``SCALE``
     - the job's LLR scale of aperture 0
   * - 0x11
     - 1
     - ``ABSENT``
     - bit ``a`` set when aperture ``a`` was absent at one or more beats of
       the codeword (see `Absent and late beats`_). The bits of apertures at
       and above ``N_APERTURE`` and bits 7..4 are 0.
   * - 0x12
     - 14
     - reserved
     - written as 0

.. list-table:: ``FLAGS``
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``GOOD``
     - the final status is good (see above), else the frame failed
   * - 1
     - ``CRC_OK``
     - the CRC of the last completed outer pass passed
   * - 2
     - ``OVERFLOW``
     - ``OVF_COUNT`` is not 0
   * - 3
     - ``ECC_SEC``
     - a single-bit error was corrected in the codeword's channel buffer or
       extrinsic memory
   * - 4
     - ``ECC_DED``
     - a double-bit error stopped the codeword
   * - 5
     - ``WATCHDOG``
     - the watchdog stopped the codeword
   * - 6
     - ``ABORTED``
     - an abort stopped the codeword
   * - 7
     - ``SYNC_LOST``
     - a re-acquisition ended the codeword while it was filling, and it was
       not decoded
   * - 8
     - ``LOST_RESET``
     - a soft reset discarded the codeword
   * - 9
     - ``HAS_DATA``
     - the entry holds frame bytes
   * - 31..10
     - reserved
     - 0

A lost-to-reset record carries only ``SEQ`` and ``FLAGS`` = 0x100, and every
other field is 0, because the codeword's descriptor was lost with the
datapath.

AXI4 write master
=================

Every burst is INCR with 16-byte beats (``AWSIZE`` = 4), 1 to 16 beats long,
16-byte aligned, and inside one 2 KiB entry. ``AWID``, ``AWCACHE`` and
``AWPROT`` are constant (see `Ports`_). The W beats follow the order of the
addresses, and a burst's first beat may be offered before its address is
accepted. Up to 8 bursts may be outstanding (address issued, response not yet
received). All bursts use id 0, so responses return in order.

``BREADY`` is high in every cycle out of the hard reset. A response other than
OKAY halts the DMA. With that response accepted in cycle ``b``, no new burst
starts and every W beat first offered has its strobes cleared from cycle
``b + 3`` on. Beats first offered in ``b + 1`` and ``b + 2`` keep their
strobes. The DMA still sends every W beat it owes, and a beat already offered
is held unchanged. It counts ``CNT_AXI_ERR`` for every such response, sets
``IRQ_STATUS.AXI_ERR`` and ``STATUS.HALTED``, and writes no further record.
The decoder then backs up as for a full ring. A soft reset clears the halt
and writes the lost-to-reset records, which include the frame whose write
failed. A response that is discarded after a soft reset (see `Resets`_)
neither halts the DMA nor counts, whatever its code.

A response is overdue when ``BRESP_TIMEOUT`` cycles pass after the last W beat
of the oldest outstanding burst was accepted without its response. With that
beat accepted in cycle ``c``, a response in cycle ``c + BRESP_TIMEOUT`` is in
time, and the timeout is raised in the cycle after. The DMA then halts as
above, counts ``CNT_BRESP_TIMEOUT`` and sets ``IRQ_STATUS.TIMEOUT``, and only
the hard reset clears this halt. With the timeout raised in cycle ``t``, no
new burst starts and every W beat first offered has its strobes cleared from
cycle ``t + 1`` on, and a beat first offered in ``t`` keeps its strobes. The
timeout is raised once, because no burst is checked again until the hard
reset. A response that returns after its burst timed out commits nothing, so
``RING_WR_IDX``, ``CNT_RECORDS`` and ``IRQ_STATUS.RECORD`` stay as they are.
An error response that returns after its burst timed out still counts in
``CNT_AXI_ERR`` and sets ``IRQ_STATUS.AXI_ERR``, unless a soft reset has
discarded it, and ``STATUS.HALTED`` stays 1. Each burst is held to the value
in force when its last W beat is accepted, and a burst whose last beat is
accepted while the value is 0 is never checked. While ``BRESP_TIMEOUT`` is 0
no burst times out.
A burst that becomes the oldest after its limit has already run out, behind an
older burst with a longer limit, times out in the cycle after it becomes the
oldest. Bursts sent before a soft reset are checked as well, so a response
that is still owed after the reset and never arrives raises the timeout.

Registers
*********

The registers are 32 bits wide on APB4 with a 12-bit byte address. ``PREADY``
is high in every cycle out of the hard reset, so every access completes in its
first access-phase cycle. An access phase that falls in the hard reset waits
and completes in the first cycle after ``i_rst_n`` is sampled high, with a
read returning the reset value.
A read returns the value that the register held in the setup-phase cycle of
the transfer. Reads have no side effects. A write changes only the bytes whose
``PSTRB`` bit is set (counters are the exception, see below), every write of
``AP_CTRL`` restarts the combiner whatever ``PSTRB`` holds, and for
``JOB_CMD`` and ``INJ_CMD`` a byte without its ``PSTRB`` bit counts as 0.
``PSLVERR`` is high in the access phase of:

* any access to an address not in the map (a read returns 0);
* a write to a read-only register (it changes nothing);
* a ``JOB_CMD`` write with ``PUSH`` set that the queue refuses (see
  ``JOB_CMD``).

Reserved bits read as 0 and ignore writes. The registers, fields and
counters of apertures at and above ``N_APERTURE`` (``AP_CTRL.ENABLE`` bits,
``AP_DELAYa``, ``JOB_LLR_APa``, ``AP_ABSENT_CNTa`` and ``AP_LATE_CNTa``) read
as 0 and ignore writes without ``PSLVERR``. The access types are RW
(read-write), RO (read-only), W1C (write 1 to clear), WO (write-only, reads
0 without error), W1S (write 1 to start) and WC (counter, read as a value,
and any write clears the whole counter).

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
   * - 0x000
     - ``ID``
     - RO
     - 0x4150_5A01
   * - 0x004
     - ``PARAMS``
     - RO
     - the build's parameters, 0x2008_4874 in the shipped build
   * - 0x008
     - ``CTRL``
     - RW, W1S
     - 0x0000_0000
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x0000_0000
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0x0000_0000
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0x0000_0000
   * - 0x020
     - ``JOB_CFG``
     - RW
     - 0x0000_0820
   * - 0x024
     - ``JOB_LLR``
     - RW
     - 0x0028_0010
   * - 0x028
     - ``JOB_COUNT``
     - RW
     - 0x0000_0000
   * - 0x02C
     - ``JOB_CMD``
     - WO
     - 0x0000_0000
   * - 0x030
     - ``JOB_STATUS``
     - RO
     - 0x0000_0000
   * - 0x034
     - ``JOB_ACCEPTED``
     - RO
     - 0x0000_0000
   * - 0x038
     - ``NEXT_SEQ``
     - RO
     - 0x0000_0000
   * - 0x03C
     - ``OLDEST_SEQ``
     - RO
     - 0x0000_0000
   * - 0x040
     - ``SYNC_CFG``
     - RW
     - 0x0003_0000
   * - 0x044
     - ``WDOG_CYCLES``
     - RW
     - 0x0004_0000
   * - 0x048
     - ``BRESP_TIMEOUT``
     - RW
     - 0x0010_0000
   * - 0x04C
     - ``INJ_CMD``
     - WO
     - 0x0000_0000
   * - 0x050
     - ``RING_BASE_LO``
     - RW
     - 0x0000_0000
   * - 0x054
     - ``RING_BASE_HI``
     - RW
     - 0x0000_0000
   * - 0x058
     - ``RING_ENTRIES``
     - RW
     - 0x0000_0010
   * - 0x05C
     - ``RING_RD_IDX``
     - RW
     - 0x0000_0000
   * - 0x060
     - ``RING_WR_IDX``
     - RO
     - 0x0000_0000
   * - 0x064
     - ``SYNC_ACQ``
     - RW
     - 0x0B0C_0E10
   * - 0x068
     - ``SYNC_LOCK``
     - RW
     - 0x0809_0A0D
   * - 0x070
     - ``ENC_CTRL``
     - RW
     - 0x0000_1000
   * - 0x080
     - ``AP_CTRL``
     - RW
     - 0x0000_0001
   * - 0x084
     - ``AP_STATUS``
     - RO
     - 0x0000_0000
   * - 0x088
     - ``MARKER_BEAT``
     - RO
     - 0x0000_0000
   * - 0x090 .. 0x09C
     - ``AP_DELAY0`` .. ``AP_DELAY3``
     - RW
     - 0x0000_0000
   * - 0x0A4 .. 0x0AC
     - ``JOB_LLR_AP1`` .. ``JOB_LLR_AP3``
     - RW
     - 0x0028_0010
   * - 0x100 .. 0x140
     - error counters
     - WC
     - 0x0000_0000
   * - 0x150 .. 0x15C
     - ``AP_ABSENT_CNT0`` .. ``AP_ABSENT_CNT3``
     - WC
     - 0x0000_0000
   * - 0x160 .. 0x16C
     - ``AP_LATE_CNT0`` .. ``AP_LATE_CNT3``
     - WC
     - 0x0000_0000

Every other address in 0x000 .. 0xFFF is unmapped.

Fields
======

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 62

   * - register
     - field
     - bits
     - meaning
   * - ``PARAMS``
     - ``NZ_MAX``
     - 3..0
     - pairs kept per symbol
   * -
     - ``LLR_W``
     - 7..4
     - extrinsic width
   * -
     - ``SM_W``
     - 11..8
     - alpha and beta width
   * -
     - ``N_APERTURE``
     - 15..12
     - aperture inputs
   * -
     - ``N_OUTER``
     - 20..16
     - outer window engines
   * -
     - ``WIN_LEN``
     - 29..24
     - window length
   * - ``CTRL``
     - ``ENABLE``
     - 0
     - 1 lets the head job accept codewords and the DMA start records. At 0
       acceptance pauses (the job stays at the head) and the DMA starts no
       new record, while a record already started finishes.
   * -
     - ``LOOPBACK``
     - 1
     - 1 feeds the encoder's stream to the decoder
   * -
     - ``SOFT_RESET``
     - 2
     - W1S. Writing 1 starts a soft reset. Reads 1 until the soft reset is
       complete. Writing 1 while it reads 1 has no further effect.
   * - ``STATUS``
     - ``SYNC``
     - 1..0
     - sync state: 0 SEARCH, 1 VERIFY, 2 LOCK, 3 FLYWHEEL
   * -
     - ``BUSY``
     - 4
     - a codeword is being decoded, or its record waits for the DMA or for
       the write response of its status record. A codeword that fills or
       waits in the channel store does not set it.
   * -
     - ``HALTED``
     - 5
     - the DMA is halted by an error response or a timeout
   * -
     - ``SOFT_BUSY``
     - 6
     - a soft reset is in progress (same as ``CTRL.SOFT_RESET``)
   * -
     - ``JOB_ACTIVE``
     - 7
     - the queue holds a head job
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - one bit a source
     - 13..0
     - see `Interrupts`_
   * - ``JOB_CFG``
     - ``MODE``
     - 1..0
     - PPM order of the next job pushed (0: M = 16, 1: 32, 2: 64, 3: 128)
   * -
     - ``RATE``
     - 4
     - 0 rate 1/2, 1 rate 2/3
   * -
     - ``EARLY_STOP``
     - 5
     - stop a codeword at its first passing CRC
   * -
     - ``ITER_LIMIT``
     - 12..8
     - iteration limit, 1 to 16 (reset 8)
   * -
     - ``JOB_ID``
     - 31..24
     - job id
   * - ``JOB_LLR``
     - ``SCALE``
     - 7..0
     - LLR scale per photon of aperture 0, unsigned with 3 fraction bits
       (reset 16, 2.0)
   * -
     - ``ERASE``
     - 27..16
     - erasure metric of aperture 0, unsigned with 3 fraction bits (reset 40,
       5.0)
   * - ``JOB_LLR_APa``
     - ``SCALE``, ``ERASE``
     - 7..0, 27..16
     - the same for aperture ``a``, 1 to 3, with the same reset values
   * - ``JOB_COUNT``
     - ``COUNT``
     - 31..0
     - codewords the job accepts, 0 for no limit
   * - ``JOB_CMD``
     - ``PUSH``
     - 0
     - push ``JOB_CFG``, ``JOB_LLR``, ``JOB_LLR_AP1`` to ``JOB_LLR_AP3`` and
       ``JOB_COUNT`` as a new job
   * -
     - ``FLUSH``
     - 1
     - end the head job after the codewords it has accepted
   * -
     - ``ABORT``
     - 2
     - abort job ``ABORT_JOB``
   * -
     - ``ABORT_JOB``
     - 15..8
     - job id for ``ABORT``
   * - ``JOB_STATUS``
     - ``COUNT``
     - 1..0
     - jobs in the queue (0, 1 or 2)
   * -
     - ``HEAD_JOB``
     - 15..8
     - id of the head job (0 when empty)
   * -
     - ``LAST_JOB``
     - 23..16
     - id of the job that ended last
   * -
     - ``LAST_END``
     - 25..24
     - how it ended: 0 count, 1 flush, 2 abort, 3 soft reset
   * -
     - ``ENDED``
     - 26
     - a job has ended since the hard reset
   * - ``JOB_ACCEPTED``
     - ``ACCEPTED``
     - 31..0
     - codewords accepted by the head job so far (0 when empty)
   * - ``NEXT_SEQ``
     - ``SEQ``
     - 15..0
     - sequence number of the next accepted codeword
   * - ``OLDEST_SEQ``
     - ``SEQ``
     - 15..0
     - oldest sequence number without a record (equals ``NEXT_SEQ`` when
       every accepted codeword is reported)
   * - ``SYNC_CFG``
     - ``LOSS_COUNT``
     - 19..16
     - consecutive misses that drop lock, 1 to 15 (reset 3). A value of 0
       acts as 1. A miss behind a hit that LOCK kept drops lock at once (code
       and decoder specification, Slips).
   * - ``WDOG_CYCLES``
     - ``CYCLES``
     - 31..0
     - watchdog limit in cycles, 0 disables (reset 262,144)
   * - ``BRESP_TIMEOUT``
     - ``CYCLES``
     - 31..0
     - write-response limit in cycles, 0 disables (reset 1,048,576)
   * - ``INJ_CMD``
     - ``CHSTORE``
     - 0
     - arm an error injection into the next channel-store row write
   * -
     - ``EXTR``
     - 1
     - arm an error injection into the next extrinsic-memory write
   * -
     - ``DOUBLE``
     - 4
     - inject two flipped bits instead of one
   * - ``RING_BASE_LO``
     - ``BASE``
     - 31..11
     - ring base address bits 31..11 (bits 10..0 read 0)
   * - ``RING_BASE_HI``
     - ``BASE``
     - 7..0
     - ring base address bits 39..32
   * - ``RING_ENTRIES``
     - ``ENTRIES``
     - 15..0
     - ring entries, 2 to 65,535 (reset 16)
   * - ``RING_RD_IDX``
     - ``IDX``
     - 15..0
     - next entry software reads
   * - ``RING_WR_IDX``
     - ``IDX``
     - 15..0
     - next entry the DMA writes
   * - ``SYNC_ACQ``
     - ``ACQ_M16``
     - 5..0
     - acquisition threshold at M = 16, 0 to 32 (reset 16). A value above
       32 never hits, and 0 hits at every beat.
   * -
     - ``ACQ_M32``
     - 13..8
     - the same at M = 32 (reset 14)
   * -
     - ``ACQ_M64``
     - 21..16
     - the same at M = 64 (reset 12)
   * -
     - ``ACQ_M128``
     - 29..24
     - the same at M = 128 (reset 11)
   * - ``SYNC_LOCK``
     - ``LOCK_M16``
     - 5..0
     - threshold at the expected marker position at M = 16, with the
       range and rules of ``ACQ_M16`` (reset 13)
   * -
     - ``LOCK_M32``
     - 13..8
     - the same at M = 32 (reset 10)
   * -
     - ``LOCK_M64``
     - 21..16
     - the same at M = 64 (reset 9)
   * -
     - ``LOCK_M128``
     - 29..24
     - the same at M = 128 (reset 8)
   * - ``ENC_CTRL``
     - ``ENABLE``
     - 0
     - encoder takes user frames
   * -
     - ``MODE``
     - 5..4
     - encoder PPM order, coded as in ``JOB_CFG``
   * -
     - ``RATE``
     - 8
     - encoder rate, 0 rate 1/2, 1 rate 2/3
   * -
     - ``PULSE``
     - 15..12
     - count sent in a pulse slot (reset 1)
   * - ``AP_CTRL``
     - ``ENABLE``
     - 3..0
     - bit ``a`` enables aperture ``a`` (reset 1, aperture 0 alone). Every
       write restarts the combiner (see `Restart`_).
   * - ``AP_STATUS``
     - ``ABSENT``
     - 3..0
     - bit ``a`` set when aperture ``a`` was absent at the last combined beat
       (see `Absent and late beats`_)
   * - ``MARKER_BEAT``
     - ``BEAT``
     - 15..0
     - beat number of the first combined beat of the last marker hit (see
       `Alignment`_)
   * -
     - ``VALID``
     - 16
     - a hit has set ``BEAT`` since the last restart of the combiner
   * - ``AP_DELAYa``
     - ``DELAY``
     - 8..0
     - delay of aperture ``a`` in slots, taken at the next restart (see
       `Delay`_)

Job queue
=========

A ``JOB_CMD`` write acts on the fields whose bits are set, in the order abort,
flush, push. ``PUSH`` is refused, with ``PSLVERR`` and with
``IRQ_STATUS.JOB_REJECT`` set, when the queue holds two jobs at the start of
the access cycle or when ``JOB_CFG.ITER_LIMIT`` is 0 or above 16. A refused
push changes nothing else, and abort or flush in the same write still act. A
job that ends in the cycle of a push does not make room for that push.
Pushing into an empty queue makes the job the head at once, and it starts
accepting in the next cycle when ``CTRL.ENABLE`` is 1.

When ``FLUSH`` and ``ABORT`` are set in one write, both act. The head job
ends (as an abort when ``ABORT_JOB`` is its id, else as a flush), and the
codewords with id ``ABORT_JOB`` are stopped. ``FLUSH`` on an empty queue has no effect. A job
that reaches its count in the cycle of an abort or flush write ends by count,
with every codeword it accepted, and the abort still stops those codewords.
The flush then has no further effect, so the waiting job becomes the head as
after any count end.
An abort during a soft reset reaches no codeword, because the datapath is
discarded anyway.

Interrupts
==========

``IRQ_STATUS`` bit ``n`` sets when its event occurs, whatever
``IRQ_ENABLE`` holds, and clears when software writes 1 to it. When a write of
1 meets a new event of the same bit in one cycle, the event wins and the bit
stays set. ``o_irq`` is high in the cycle after ``IRQ_STATUS & IRQ_ENABLE``
becomes nonzero and low in the cycle after it becomes zero.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - event
   * - 0
     - ``RECORD``
     - a status record was written (its response returned)
   * - 1
     - ``JOB_END``
     - a job ended
   * - 2
     - ``JOB_REJECT``
     - a push was refused
   * - 3
     - ``LOCK``
     - sync entered LOCK from VERIFY
   * - 4
     - ``LOSS``
     - sync dropped lock (``LOSS_COUNT`` misses, a re-acquisition, or a miss
       at the expected position behind a hit that LOCK kept). A sync
       restart for a new M, at a soft reset, at a switch of
       ``CTRL.LOOPBACK`` or at a restart of the combiner does not set it.
   * - 5
     - ``DROP``
     - a codeword was dropped
   * - 6
     - ``ECC_SEC``
     - a single-bit error was corrected (either memory)
   * - 7
     - ``ECC_DED``
     - a double-bit error was detected (either memory)
   * - 8
     - ``AXI_ERR``
     - a write response other than OKAY
   * - 9
     - ``TIMEOUT``
     - a write response is overdue
   * - 10
     - ``WDOG_STUCK``
     - a cancelled pass was not acknowledged in time
   * - 11
     - ``SOFT_DONE``
     - a soft reset completed
   * - 12
     - ``ENC_LEN_ERR``
     - a user frame had the wrong length
   * - 13
     - ``AP_ABSENT``
     - an aperture was absent at ``AP_ABSENT_RUN`` combined beats in a row

Error counters
==============

Every counter is 32 bits, counts at most one event a cycle and saturates at
0xFFFF_FFFF. Any write clears it, whatever ``PSTRB`` holds. When the
clear meets an event in the same cycle the counter reads 1 afterwards, so no
event is lost. Counters keep counting during a soft reset (its events stop
because the datapath is held).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_DROP_CW``
     - codewords dropped at their marker (see `Slot input`_)
   * - 0x104
     - ``CNT_DROP_BEAT``
     - combined beats of dropped codewords
   * - 0x108
     - ``CNT_LOCK``
     - entries into LOCK from VERIFY
   * - 0x10C
     - ``CNT_LOCK_LOSS``
     - losses of lock
   * - 0x110
     - ``CNT_CH_SEC``
     - row reads of the channel store with a corrected single-bit error in one or more of its symbols
   * - 0x114
     - ``CNT_CH_DED``
     - row reads of the channel store with a detected double-bit error in one or more of its symbols
   * - 0x118
     - ``CNT_EXT_SEC``
     - read cycles of the extrinsic memory with a corrected single-bit error in one or more entries
   * - 0x11C
     - ``CNT_EXT_DED``
     - read cycles of the extrinsic memory with a detected double-bit error in one or more entries
   * - 0x120
     - ``CNT_OVF_CW``
     - codewords reported with at least one overflowed symbol
   * - 0x124
     - ``CNT_GOOD``
     - codewords reported good
   * - 0x128
     - ``CNT_FAILED``
     - codewords reported failed, lost-to-reset records excluded
   * - 0x12C
     - ``CNT_WDOG``
     - codewords stopped by the watchdog
   * - 0x130
     - ``CNT_RECORDS``
     - status records written, lost-to-reset records included
   * - 0x134
     - ``CNT_ENC_FRAMES``
     - user frames encoded
   * - 0x138
     - ``CNT_ENC_LEN_ERR``
     - user frames of the wrong length
   * - 0x13C
     - ``CNT_AXI_ERR``
     - write responses other than OKAY
   * - 0x140
     - ``CNT_BRESP_TIMEOUT``
     - overdue write responses

``CNT_OVF_CW``, ``CNT_GOOD``, ``CNT_FAILED`` and ``CNT_WDOG`` count when the
iteration controller hands the codeword's result to the DMA, which can be
earlier than its record.

The aperture counters follow the same rules, one of each kind for every
aperture ``a`` (see `Absent and late beats`_).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x150 + 4 ``a``
     - ``AP_ABSENT_CNTa``
     - combined beats that reached the ingest with aperture ``a`` absent
   * - 0x160 + 4 ``a``
     - ``AP_LATE_CNTa``
     - late beats of aperture ``a``

Error injection
===============

A write to ``INJ_CMD`` with ``CHSTORE`` or ``EXTR`` set arms that memory (both
when both are set). The armed memory flips one bit, or two bits when
``DOUBLE`` was set, of the stored code word (data and check bits together) of
one symbol or entry of its next write, and then disarms. Which bits and which
symbol or entry are chosen is not specified. A second arm before that write
replaces the first. Arming one memory leaves the arm of the other, with its
``DOUBLE`` setting, as it is. An arm written during a soft reset, while
``STATUS.SOFT_BUSY`` reads 1, is lost, and a soft reset disarms both memories. A single flip is corrected and
counted on every read of that entry. A double flip is detected on read and
stops the codeword that reads it.

Simultaneous requests
=====================

.. list-table::
   :header-rows: 1

   * - requests meeting
     - outcome
   * - W1C write and a new event on one ``IRQ_STATUS`` bit
     - the event wins, the bit stays set
   * - write to ``IRQ_ENABLE`` and a new event
     - both take effect, ``o_irq`` follows one cycle later
   * - counter clear and a counter event
     - the counter reads 1
   * - counter event at 0xFFFF_FFFF
     - the counter stays at 0xFFFF_FFFF
   * - push with two jobs held, or in the cycle the head job ends
     - refused (see `Job queue`_)
   * - abort and flush in one write
     - both act (see `Job queue`_)
   * - abort or flush and the head job's last codeword
     - the job ends by count, and the flush does not reach the waiting job
   * - codeword commit in the cycle of an abort, flush or soft-reset write
     - the codeword is accepted by the head job (and then aborted or
       reported lost to reset)
   * - ``RING_RD_IDX`` write and the DMA's full check
     - the check in the write cycle uses the old index, the next cycle the
       new one, so an advance can delay the DMA by one cycle only
   * - soft-reset write and the head job's last codeword
     - the head job ends by count, and the waiting job stays queued and
       starts after the soft reset
   * - ``CTRL.SOFT_RESET`` written while a soft reset runs
     - no effect, the running soft reset continues
   * - hard reset during a soft reset
     - the hard reset wins and resets everything
   * - push, register writes or ``INJ_CMD`` during a soft reset
     - register writes and pushes act normally, and an injection arm is lost
   * - ``CTRL.ENABLE`` cleared during a job
     - acceptance pauses and resumes when it is set again
   * - events of two sources on one ``IRQ_STATUS`` bit
     - the bit sets once
   * - ``SYNC_ACQ`` or ``SYNC_LOCK`` write while the ingest searches or
       tracks a marker
     - a marker ending at a beat taken in the access cycle of the write or
       later is checked with the new value, and one ending at an earlier
       beat with the old value
   * - ``SYNC_CFG`` write while the ingest tracks a marker
     - the ingest uses the new loss count from its next check
   * - ``ENC_CTRL`` write while a frame is encoded
     - applies from the next frame
   * - watchdog expiry (cycle ``e``) and the end of an outer pass (the
       SISO's done in cycle ``d``)
     - When ``e`` >= ``d`` the pass counts in full: ``ITERS`` includes it,
       ``CRC_OK`` is its CRC and ``HAS_DATA`` is 1. If the pass ends the
       decode, the record has no ``WATCHDOG`` and ``GOOD`` follows the CRC.
       Otherwise the codeword is stopped with ``WATCHDOG`` and ``GOOD`` = 0
       and makes no further outer pass. When ``e`` = ``d - 1`` the codeword is
       stopped with ``WATCHDOG`` and ``GOOD`` = 0, and the pass still counts
       as above. An earlier expiry cancels the pass, so ``ITERS`` leaves it
       out and ``HAS_DATA`` is 0.
   * - watchdog expiry and the end of an inner pass
     - An expiry in the cycle of the inner SISO's done or earlier stops the
       codeword with ``WATCHDOG`` and ``GOOD`` = 0, and ``ITERS`` counts the
       outer passes completed before it.
   * - abort of a codeword's job (access phase ``A``) and the end of its
       outer pass (cycle ``d``)
     - As for a watchdog expiry in cycle ``A + 1``, with ``ABORTED`` in
       place of ``WATCHDOG``: with ``A`` >= ``d - 1`` the pass counts and a
       pass that ends the decode keeps its result without ``ABORTED``, with
       ``A`` = ``d - 2`` the codeword is stopped and the pass counts, and an
       earlier abort cancels the pass. At the end of an inner pass the abort
       stops the codeword as the watchdog does.
   * - ``CTRL.ENABLE`` set (access phase ``A``) when a codeword would commit
       in ``A`` or ``A + 1``
     - A codeword is accepted only when acceptance is on both in the cycle
       in which its first beat is checked and in its commit cycle (see
       `Slot input`_ for both). In LOCK and FLYWHEEL the check is in the
       cycle before the commit, except for the codeword directly behind a
       provisional one. A codeword that would commit in ``A`` or ``A + 1``
       is neither accepted nor counted, and the first one accepted commits
       in ``A + 2`` or later. Records start again from ``A + 1``.
   * - switch of ``CTRL.LOOPBACK`` (access phase ``A``) and the commit
       (cycle ``C``) of a provisional codeword
     - The ingest acts on the switch in ``A + 2``. With ``A`` >= ``C - 2``
       the marker after the codeword was checked on the old input, and the
       codeword is accepted and decoded normally. With ``A`` <= ``C - 3`` it
       is discarded without a record and takes no sequence number. Either
       way sync restarts in SEARCH in ``A + 2`` without ``IRQ_STATUS.LOSS``.
       A codeword whose first beat behind that marker was checked before
       ``A + 2`` is filling at the switch and is accepted and reported with
       ``SYNC_LOST``.
   * - ``BRESP_TIMEOUT`` write (access phase ``A``) and the acceptance of a
       burst's last W beat (cycle ``c``)
     - The burst is held to the value in force in ``c``, which is the old
       value when ``A`` = ``c`` and the new one when ``A`` <= ``c - 1``. A
       write of 0 still stops every check from ``A + 1`` while the register
       stays 0, and a burst held to a nonzero value is checked against it
       again once the register is nonzero.
   * - ``WDOG_CYCLES`` write (access phase ``A``) while codewords are in
       flight
     - From ``A + 1`` every codeword bound and not yet ended is checked
       against the new value, counted from its own binding. A codeword bound
       in cycle ``b`` expires in the first cycle from ``A + 1`` on that is at
       least ``b + WDOG_CYCLES + 1``, so one that has already run longer
       expires in ``A + 1``. A codeword already stopped, or whose decode has
       ended, keeps its result. While the value is 0 no codeword expires, and
       the count from binding goes on.
   * - ``AP_CTRL`` write (access phase ``A``) and beats at the aperture
       inputs
     - The combiner restarts in ``A + 1``. Beats taken up to ``A + 1`` are
       handled with the old enable mask and delays, and the combined beats
       that leave up to ``A + 1`` reach the ingest. Everything else that the
       combiner holds is discarded, and beats taken from ``A + 2`` on use the
       new values (see `Restart`_).
   * - ``AP_CTRL`` write (access phase ``A``) and a filling codeword or the
       commit (cycle ``C``) of a provisional codeword
     - The ingest acts in ``I = A + COMBINE_LAT + 2``. With ``C`` <= ``I``
       the provisional codeword is accepted and decoded normally, and with
       ``C`` > ``I`` it is discarded without a record and takes no sequence
       number. A codeword whose first beat was checked before ``I`` is
       accepted and reported with ``SYNC_LOST``. Sync restarts in SEARCH in
       ``I`` without ``IRQ_STATUS.LOSS``.
   * - ``AP_CTRL`` write while a codeword fills ahead of a change of M
     - The restart ends the codeword with ``SYNC_LOST`` as above, and sync
       restarts in SEARCH at the head job's M.
   * - ``AP_CTRL`` write and a switch of ``CTRL.LOOPBACK``
     - Each acts as given for it, the restart on sync only when the ingest
       takes the combined stream in ``I``. Sync ends in SEARCH on the input
       selected last. In loopback the write restarts the combiner alone.
   * - two ``AP_CTRL`` writes in a row
     - each restarts the combiner, and the values of the last one hold
   * - ``AP_DELAY`` write while beats are combined
     - no effect until the next restart
   * - ``AP_CTRL`` write during a soft reset
     - The register takes the value at once. A write before the datapath
       reset restarts the combiner and the ingest as above, and the soft reset
       then discards the codewords in flight as always. A write whose restart
       cycle ``A + 1`` falls in the datapath reset has no effect beyond the
       reset's own restart. The combiner leaves the reset with the values that
       ``AP_CTRL`` and ``AP_DELAY`` hold in its last cycle.
   * - ``AP_CTRL`` write in the first cycle after a hard or soft reset
     - as any ``AP_CTRL`` write, the beats taken in that cycle and the next
       being handled with the values held in the reset
   * - soft-reset write and beats at the aperture inputs
     - The combiner goes on until the datapath reset, which discards what it
       holds and the beats taken in the ``COMBINE_LAT - 1`` cycles before it,
       late or not, without late events (see `Restart`_). Beats offered in the
       datapath reset are not taken, and the first beat taken after it starts
       the combiner anew.
   * - a marker check, hit or miss, and the restart of sync in one cycle ``I``
     - the restart wins, the check is not acted on, no loss or lock of sync
       is counted and ``MARKER_BEAT`` reads 0

Rules for the units
*******************

The top-level behaviour above relies on these rules between units.

* The job manager holds ``i_desc`` (the head job's settings and the next
  sequence number) stable while ``i_desc_valid`` is high, except for the
  sequence number, which advances in the cycle after ``o_desc_take``.
  ``i_desc_valid`` is low for at least one cycle between two jobs.
* The ingest pulses ``o_desc_take`` only in a cycle with ``i_desc_valid``
  high, and the codeword takes the descriptor shown in that cycle. When
  ``i_desc_valid`` falls while a provisional codeword waits for VERIFY, that
  codeword is discarded without a record.
* The iteration controller receives an ``i_accept`` pulse with the job id
  (``i_accept_job``) in the cycle of every ``o_desc_take``. At most four
  accepted codewords are not yet taken by the controller at any time, because
  the channel store lets at most four codewords wait (Slot input), and every
  codeword offered to it was accepted.
  The controller stops every codeword with job id ``i_abort_job`` accepted
  before the ``i_abort`` pulse whose decode has not ended, including codewords
  still in the front end or the channel store, whatever other aborts and
  acceptances come between the pulse and the take. A codeword accepted in the
  cycle of the pulse is not stopped by it. A codeword whose decode has ended
  keeps its result while its record waits for the DMA. The controller measures
  the watchdog from the binding of a codeword to a slot, treats
  ``i_wdog_cycles`` = 0 as disabled, and raises ``o_wdog_stuck`` as described
  in `Jobs`_.
* The DMA reports drained only when no AWVALID is raised and no W beat is
  owed. It writes the lost-to-reset records from ``o_oldest_unreported`` up
  to ``i_lost_upto - 1`` after the ``i_lost_valid`` pulse, and its
  ``o_ev_record`` pulses once for every record (lost-to-reset records
  included) when the record's response returns OKAY before its burst times
  out.
* The DMA returns the decision buffer of a record with data after the
  record's status write. A codeword that completes without data
  (``HAS_DATA`` = 0) holds no decision buffer when it reaches the DMA, so the
  iteration controller frees any buffer it bound to it.
* The channel store and the interleaver treat ``i_inj_arm`` as a one-cycle
  pulse that arms them, with ``i_inj_double`` sampled in the same cycle.
* The register block pulses the combiner's ``i_restart``, and the same
  restart to the ingest, for one cycle in the cycle after the access phase of
  every ``AP_CTRL`` write, and drives ``i_cfg_enable`` and ``i_cfg_delay`` from ``AP_CTRL`` and
  ``AP_DELAY0`` to ``AP_DELAY3``.
* The combiner takes ``i_cfg_enable`` and ``i_cfg_delay`` in reset and on
  ``i_restart`` only, and ``o_ap_tready`` is high in every cycle out of
  reset. ``o_valid`` offers a combined beat in the cycle in which it reaches
  the ingest, without a ready, and the beats since the last restart or reset
  carry consecutive numbers on ``o_beat_num``. For an aperture that is not
  enabled ``o_data`` is 0, ``o_erased`` all ones and ``o_absent`` 0.
  ``o_absent`` is high only with ``o_valid``.
* ``o_ev_late`` pulses once for every late beat, except the late beats that
  a datapath reset discards. ``o_ev_absent`` and
  ``o_ev_absent_run`` pulse with the combined beat on ``o_valid`` that they
  belong to. ``o_absent_now`` holds ``o_absent`` of the last combined beat
  since the last restart or reset, and is 0 before the first.
* The ingest takes every beat on ``o_valid`` while it takes the combined
  stream, acts on a restart ``COMBINE_LAT + 1`` cycles after ``i_restart``,
  gathers ``o_absent`` over the beats of every codeword into its ``ABSENT``
  field and sets ``MARKER_BEAT``. For the encoder's stream it forms aperture
  0 from that stream and presents the other apertures as not enabled.
* Every unit's event outputs are one-cycle pulses, one per event, except
  ``o_wdog_stuck``, which is a level. An interrupt status bit sets in every
  cycle in which its event input is high.
