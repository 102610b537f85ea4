Alpheratz-SCPPM interface specification
#######################################

Alpheratz-SCPPM (top module ``apz_scppm``) decodes codewords from a slot
stream and writes the decoded frames with a status record each into a ring in
memory. It also encodes user frames into a slot stream, which leaves the block
or, in loopback, feeds its own decoder. Software controls it through APB4
registers. The code, the slot stream format and the decoder arithmetic are
defined in the code and decoder specification. This document specifies what is
seen at the ports and in the registers.

Everything runs on one clock, ``i_clk`` (533 MHz). There is no clock crossing.
Every reset is synchronous and active low.

Ports
*****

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
   * - ``i_slot_tvalid``
     - in
     - 1
     - slot input beat valid
   * - ``o_slot_tready``
     - out
     - 1
     - slot input ready, high whenever the datapath is out of reset
   * - ``i_slot_tdata``
     - in
     - 64
     - 16 slot counts, lane ``i`` in bits ``4i+3 .. 4i``
   * - ``i_slot_tuser``
     - in
     - 16
     - erasure mask, bit ``i`` marks lane ``i`` erased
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
     - 16 slot counts, same lane order as the slot input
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
every datapath unit (ingest and sync, compressor, channel store, both SISOs,
interleaver, iteration controller, encoder, and the frame and burst state of
the output DMA). It keeps the registers and their settings, the job queue, the
error counters, the interrupt status, the ring pointers, the next sequence
number, the oldest unreported sequence number and the count of outstanding
write responses. The datapath reset (internal signal ``dp_rst_n``) is low
during the hard reset and during the soft-reset hold below, so the datapath
leaves a hard reset in the same cycle as the register block.

No port accepts a transfer while the logic behind it is in reset.
``o_slot_tready`` and ``o_data_tready`` are low while the datapath reset is
asserted. With ``ENC_CTRL.ENABLE`` at 1, ``o_data_tready`` is high in the
first cycle after the datapath reset. ``PREADY`` is low from the first clock
edge that samples ``i_rst_n`` low until the first edge that samples it high,
so it is high again in the first cycle after the reset. The encoder offers no
new beat on ``o_tx`` from the cycle after the write to ``CTRL.SOFT_RESET``
until the soft reset is complete. A beat already offered in that cycle is held
unchanged until it is accepted, even through the datapath reset, and
``o_tx_tvalid`` is otherwise low. Slot beats offered while the datapath reset
is asserted are not taken and not counted.

Soft-reset sequence
===================

A soft reset runs these steps in order.

1. The job manager stops codeword acceptance in the cycle after the write to
   ``CTRL.SOFT_RESET``. A codeword committed in the cycle of the write is
   still accepted.
2. One cycle later, with acceptance stopped, the next sequence number is
   captured as ``LOST_UPTO``.
3. The DMA is asked to drain. It keeps a raised AWVALID until the address is
   accepted and sends every W beat it owes for the addresses it has raised,
   with WLAST in place. A beat already offered is held unchanged until it is
   accepted, and every beat not yet offered goes out with WSTRB cleared. It
   starts no new burst. When no AWVALID is raised and no W beat is owed it
   reports drained. BREADY stays high throughout.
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
frame is encoded whole. Sync returns to SEARCH, which is not counted as a loss
of lock.

Slot input
**********

The slot input carries 16 slots a beat in the format of the code and decoder
specification. It is never back-pressured, so ``o_slot_tready`` is high in every
cycle in which the datapath is out of reset. A beat is taken in every cycle
with ``i_slot_tvalid`` high. A cycle with
``i_slot_tvalid`` low carries no slots and advances no slot timing. Lane
``i`` is erased when ``i_slot_tuser[i]`` is 1. An erased slot contributes
nothing to the marker correlation, whatever its count, and is decoded with
the job's erasure metric. There is no TLAST on this input. Codeword timing
comes from the marker.

The ingest searches for the marker of the PPM order of the job at the head of
the queue (or of the last job, when the queue is empty). Before the first push
after the hard reset it searches at M = 16, the reset value of
``JOB_CFG.MODE``. Sync follows the states of the code and decoder
specification. Every marker check uses the acquisition and lock thresholds of
the PPM order that sync searches or tracks at that beat (``SYNC_ACQ`` and
``SYNC_LOCK``) and the loss count in ``SYNC_CFG``. A codeword is accepted only
while a job is active and accepting (see `Jobs`_). A codeword whose marker
arrives while no channel buffer is free is dropped whole. It takes no sequence
number and counts once in ``CNT_DROP_CW``, and each of its beats counts in
``CNT_DROP_BEAT``. Codewords that arrive while no job accepts are neither
accepted nor counted.

A codeword is committed, and takes its sequence number, in LOCK and FLYWHEEL
in cycle ``c + 4`` when its first beat (the beat after the last marker beat) is
taken at the slot input in cycle ``c``. Its first beat is checked for
acceptance in ``c + 3``. The first codeword after a new marker position is
taken provisionally in VERIFY and committed only by the marker after it, in
cycle ``m + 4`` when the last beat of that marker is taken in cycle ``m``. The
codeword behind it is committed no earlier than ``m + 7``, so one whose first
beat directly follows the marker is committed three cycles after its check. A
stream that ends behind such a codeword leaves it without a record, with
``STATUS.SYNC`` at VERIFY, until software sends the next marker of the same M
(normally with the next frame).

The channel store holds three codewords, one filling and two decoding, and a
codeword keeps its buffer from its first beat until its decode ends. A
provisional codeword holds its buffer while it waits for VERIFY. The input
keeps pace with the decoder when every marker arrives with at most two buffers
held. Software that may not lose codewords paces the source with it, and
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
external slot input is then ignored. ``o_slot_tready`` stays high, and its
beats are discarded without being counted. ``o_tx_tvalid`` stays low.
``CTRL.LOOPBACK`` may only change while the encoder is idle.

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
waiting. A soft reset during the output ends the stream after the beat on
offer in the cycle after the ``CTRL.SOFT_RESET`` write, so the receiver sees a
short frame without TLAST. ``i_tx_tready`` may be low in any cycle, and the encoder then holds
its beat. At M = 16 the encoder produces one codeword in 3,780 cycles, so a
frame (3,812 beats) follows the previous one without a gap when frames are
offered back to back and ``i_tx_tready`` stays high.

Jobs
****

Decoder work is organised in jobs. A job gives the PPM order M, the code rate,
the iteration limit (1 to 16), early stopping, the LLR scale, the erasure
metric, a codeword count and an 8-bit job id. Software writes them into
``JOB_CFG``, ``JOB_LLR`` and ``JOB_COUNT`` and pushes them with
``JOB_CMD.PUSH``. The queue holds two jobs, the head job, which accepts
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
registers, never affects a codeword already accepted. A job ends in one of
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
no new codeword and the ingest drops codewords at their markers. No accepted
codeword is lost. Software advances ``RING_RD_IDX`` after reading entries and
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
     - the job's erasure metric (12 bits)
   * - 0x10
     - 1
     - ``SCALE``
     - the job's LLR scale
   * - 0x11
     - 15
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
OKAY halts the DMA. It then starts no new burst, sends the W beats it owes with
strobes cleared (a beat already offered is held unchanged), counts
``CNT_AXI_ERR`` for every such response, sets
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
the hard reset clears this halt. Each burst is held to the value in force when
its last W beat is accepted, and a burst whose last beat is accepted while the
value is 0 is never checked. While ``BRESP_TIMEOUT`` is 0 no burst times out.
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
``PSTRB`` bit is set (counters are the exception, see below), and for
``JOB_CMD`` and ``INJ_CMD`` a byte without its ``PSTRB`` bit counts as 0.
``PSLVERR`` is high in the access phase of:

* any access to an address not in the map (a read returns 0);
* a write to a read-only register (it changes nothing);
* a ``JOB_CMD`` write with ``PUSH`` set that the queue refuses (see
  ``JOB_CMD``).

Reserved bits read as 0 and ignore writes. The access types are RW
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
     - the build's parameters, 0x2008_0874 in the shipped build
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
   * - 0x100 .. 0x140
     - error counters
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
     - 12..0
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
     - LLR scale per photon, unsigned with 3 fraction bits (reset 16, 2.0)
   * -
     - ``ERASE``
     - 27..16
     - erasure metric, unsigned with 3 fraction bits (reset 40, 5.0)
   * - ``JOB_COUNT``
     - ``COUNT``
     - 31..0
     - codewords the job accepts, 0 for no limit
   * - ``JOB_CMD``
     - ``PUSH``
     - 0
     - push ``JOB_CFG``, ``JOB_LLR`` and ``JOB_COUNT`` as a new job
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
       acts as 1.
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
     - sync dropped lock (LOSS_COUNT misses, or a re-acquisition). A sync
       restart for a new M, at a soft reset or at a switch of
       ``CTRL.LOOPBACK`` does not set it.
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
     - codewords dropped at their marker for want of a channel buffer
   * - 0x104
     - ``CNT_DROP_BEAT``
     - slot beats of dropped codewords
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
  (``i_accept_job``) in the cycle of every ``o_desc_take``. At most three
  accepted codewords are not yet taken by the controller at any time, because
  each holds a channel buffer, and every codeword offered to it was accepted.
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
  included) when the record's response returns OKAY.
* The DMA returns the decision buffer of a record with data after the
  record's status write. A codeword that completes without data
  (``HAS_DATA`` = 0) holds no decision buffer when it reaches the DMA, so the
  iteration controller frees any buffer it bound to it.
* The channel store and the interleaver treat ``i_inj_arm`` as a one-cycle
  pulse that arms them, with ``i_inj_double`` sampled in the same cycle.
* Every unit's event outputs are one-cycle pulses, one per event, except
  ``o_wdog_stuck``, which is a level. An interrupt status bit sets in every
  cycle in which its event input is high.
