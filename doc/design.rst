Alpheratz-SCPPM design description
##################################

Alpheratz-SCPPM is built as eleven units around two soft-in soft-out
decoders that share one banked extrinsic memory. A front end (ingest,
compressor and channel store) turns the slot stream into compressed codewords,
the iteration controller runs the inner and outer SISOs on two codewords at
once, and the output DMA writes each codeword's frame and status record into a
ring in memory. An encoder produces the matching slot stream, and a register
block with a job manager controls the whole. This document describes the
units as they are built, for the engineers who maintain them. The code, the
decoder arithmetic and the parameter ranges are defined in the code and
decoder specification. The ports, registers, records and reset behaviour seen
from outside are defined in the interface specification.

Block overview
**************

::

  data AXIS --> encoder --+--> tx AXIS
                          | loopback
                          v
  ap AXIS -> combine -> ingest --> pstat --> chstore <-----------------+
                          ^                     |                      | ready,
              descriptors |        rows of four |                      | release
                          |             symbols v                      |
  APB <--> regs <--> jobmgr                 inner SISO <-------------- iterctl
                          |                     ^      pass control    ^  ^  |
                          | abort               | 16 LLRs (both SISOs) |  |  |
                          +---------------------|----------------------+  |  |
                                                v                         |  |
                                             ileave                       |  |
                                                ^                         |  |
                                                | 2 LLRs an engine        |  |
                                                v                         |  |
                                           outer SISO ---- decisions -----+  |
                                                                             v
                                                     ring <-- AXI4 write <-- dma

``ap AXIS`` stands for the ``N_APERTURE`` aperture inputs, which the combiner
aligns and passes to the ingest as one combined stream.

Every unit is one top module with its helper modules, each in its own file.
Each unit has a file list that builds it alone, and ``apz_scppm.f`` builds the
whole block.

=====================  ======================  ===========================================
unit                   file list               modules
=====================  ======================  ===========================================
Aperture combiner      ``apz_combine.f``       ``apz_combine``, ``apz_combine_lane``
Ingest and sync        ``apz_frontend.f``      ``apz_ingest``, ``apz_ingest_corr``
Compressor             ``apz_frontend.f``      ``apz_pstat``
Channel store          ``apz_frontend.f``      ``apz_chstore``
Inner SISO             ``apz_inner_siso.f``    ``apz_inner_siso``, ``apz_inner_ctrl``,
                                               ``apz_inner_fetch``, ``apz_inner_lanes``,
                                               ``apz_inner_lanegroup``,
                                               ``apz_inner_sgtree``, ``apz_inner_sggroup``,
                                               ``apz_inner_sgjoin``, ``apz_inner_prep``,
                                               ``apz_inner_rec``, ``apz_inner_wstore``,
                                               ``apz_inner_bstore``, ``apz_inner_exttree``,
                                               ``apz_inner_extgroup``, ``apz_inner_extjoin``,
                                               ``apz_inner_pkg``
Outer SISO             ``apz_outer_siso.f``    ``apz_outer_siso``, ``apz_outer_ctrl``,
                                               ``apz_outer_engine``, ``apz_outer_recursion``,
                                               ``apz_outer_acs``, ``apz_outer_bound``,
                                               ``apz_outer_pkg``
Extrinsic memory       ``apz_ileave.f``        ``apz_ileave``, ``apz_ileave_lanes``,
                                               ``apz_ileave_qpp``, ``apz_ileave_xbar``,
                                               ``apz_ileave_wbuf``
Iteration controller   ``apz_iterctl.f``       ``apz_iterctl``, ``apz_decbuf``
Encoder                ``apz_encoder.f``       ``apz_encoder``, ``apz_encoder_input``,
                                               ``apz_encoder_coder``, ``apz_encoder_buffer``,
                                               ``apz_encoder_mapper``
Output DMA             ``apz_dma.f``           ``apz_dma``, ``apz_dma_wr``, ``apz_dma_resp``
Job manager            ``apz_ctrl.f``          ``apz_jobmgr``
Registers              ``apz_ctrl.f``          ``apz_regs``, ``apz_regs_ap``, ``apz_regs_counter``,
                                               ``apz_regs_pkg``
Primitives, RAMs       ``apz_prim.f``,         ``apz_maxstar``, ``apz_secded_enc``,
                       ``apz_ram_macros.f``    ``apz_secded_dec``, ``apz_crc32_step``,
                                               ``apz_fifo``, ``apz_ram_1p``, ``apz_ram_1r1w``,
                                               ``apz_ram_1p_tiled``, ``apz_ram_1r1w_tiled``,
                                               ``apz_ram_pkg``
=====================  ======================  ===========================================

The top level ``apz_scppm`` instantiates the units and connects them by name.
It also holds the loopback select, which sends the encoder's stream either to
the tx port or to the ingest and never to both. The shared types (``desc_t``,
``sym_t``, ``cw_result_t``, the mode and rate enumerations), the geometry
constants, the marker tables, the maxstar table and the extrinsic lane map
(``lane_used``, ``lane_seg``, ``lane_offset``), which the inner SISO and the
extrinsic memory share, live in ``apz_pkg``.

Clock and resets
****************

The block runs on one clock, ``i_clk``, at 533 MHz (1,876 ps). Every port,
memory and register uses it, and there is no clock crossing. Every reset is
synchronous and active low.

There are two resets. The hard reset is the port ``i_rst_n``. The datapath
reset ``dp_rst_n`` is made by the job manager as ``i_rst_n`` and not the
soft-reset hold, so it is low during the hard reset and for the four hold
cycles of a soft reset. The register block and the job manager see only the
hard reset. The aperture combiner, ingest, compressor, channel store, both
SISOs, the extrinsic memory and the iteration controller see only the
datapath reset. The encoder
and the output DMA take both, because part of their state must survive a soft
reset. The soft-reset sequence itself is given in the interface
specification, section "Soft-reset sequence".

============  ==================================  ========================================
unit          state under the hard reset only     state under the datapath reset
============  ==================================  ========================================
Encoder       open-frame flag of the input,       frame assembly, coder, interleave
              output beat register, events        buffer, mapper sequence and skid
Output DMA    ring write index, oldest            record sequencer, burst engine, data
              unreported number, pending          queues and the halt on an error
              lost-to-reset flag, ``BREADY``,     response
              the response counts, the
              deadlines and the timeout halt
============  ==================================  ========================================

A unit in reset takes no transfer, so every ready output is gated by the
unit's own reset. The encoder's output register keeps a beat already offered
until it is accepted, and the DMA's response tracker counts off the responses
owed to bursts of the discarded epoch so that none of them completes a later
frame.

Common rules
************

Every handshake is valid/ready in the AXI sense unless it is a pulse, and
every event output is a one-cycle pulse per event. The build parameters come
from ``apz_pkg``, and every unit checks ``PARAMS_OK`` in a generate block with
``$error``.

Every codeword carries its descriptor (``desc_t``: sequence number, job, M,
rate, iteration limit, early-stop flag, LLR scale and erasure metric) from its
acceptance to its status record. The SISOs and the DMA configure themselves
per pass or per record from the descriptor they are handed, never from live
registers, so a job change never touches a codeword in flight.

Three memory ports have a fixed read latency and no back-pressure. Each takes
one request a cycle and returns the data in exactly the stated cycle.

==============  ======  ============================================================
constant        cycles  port
==============  ======  ============================================================
``CHS_RD_LAT``  3       channel store row read by the inner SISO, data corrected
``ILV_RD_LAT``  3       extrinsic memory reads, inner side and outer side
``DEC_RD_LAT``  2       decision buffer word read by the output DMA
==============  ======  ============================================================

Pass control
============

The iteration controller drives both SISOs through the same pass-control
port. ``i_start`` is a one-cycle pulse with the slot, the channel or decision
buffer, the descriptor and ``i_start_first``, which marks the codeword's first
pass on that SISO so that its boundary values read 0. ``o_busy`` is high from
the cycle after the start until the pass is complete. ``o_done`` pulses once,
when the last read has been made and the last extrinsic write (and, on the
outer side, the last decision write) has been performed. The outer SISO
raises it in the first cycle with ``o_busy`` low and accepts a new start in
that same cycle. The inner SISO raises it in its last cycle with ``o_busy``
high and accepts a new start from the next cycle. The iteration controller
starts a pass only while ``o_busy`` is low, so it serves both.

``i_cancel`` may be a pulse or a level while the SISO is busy. A cancel stops
the reads at once, drops the SISO's internal pipeline and makes no further
write. ``o_done`` then follows once the reads in flight have returned, that is
after the read latency. A cancel that meets the final write of a pass lets the
pass complete normally.

Aperture combiner
*****************

``apz_combine`` lines up the slot streams of the enabled apertures on the
common timebase and hands the ingest one combined beat a cycle, with the
counts, erasure mask and absent flag of every aperture. The rules it follows,
its constants and ``COMBINE_LAT`` are given in the interface specification,
sections "Aperture inputs" and "Aperture combining". Its input ready is the
datapath reset itself, so no aperture is ever back-pressured.

The unit holds one ``apz_combine_lane`` for each aperture and a shared part,
which keeps the next combined number ``T``, decides when it leaves and
registers the output. The enable mask and the delays are latched in reset and
on ``i_restart`` only, so a register write in between changes nothing.

Lanes
=====

A beat passes three stages of its lane before the buffer.

#. The input register forms the delayed number, keeps the undelayed number
   beside it and rotates the lanes by ``D_LANE``. A stored entry then holds
   its lanes in combined order, and only the lanes below ``D_LANE`` have to
   come from the previous beat later. A beat of an aperture that is not
   enabled is not marked present.
#. The compare stage forms the distances of the delayed and the undelayed
   number from ``T`` and from ``T + 1``, because ``T`` can move on by one while
   the beat waits, and compares the delayed number with the last number
   ``L_a``. The window, order and force tests are registered as single bits.
#. The decision stage applies the pairing rules. A late beat raises its event,
   and a beat in the window is written into the skew buffer at its delayed
   number modulo ``AP_SKEW_BEATS`` and its valid flag is set. The lane tells
   the shared part whether it lets ``T`` leave (beat ``T`` held or arriving,
   ``L_a`` after ``T``, or the aperture not enabled) and whether it forces
   ``T`` out. The lead ``L_a - T`` and the undelayed lead ``L_a - D_BEAT - T``
   are kept in registers and stepped with ``T``, so neither test needs a
   subtraction in the decision cycle. The force reads the undelayed lead, so
   the whole-beat delay does not use up the skew that the buffer absorbs.

The skew buffer is an ``apz_ram_1r1w`` of ``AP_SKEW_BEATS`` entries of 80 bits
(16 counts and the erasure mask). The valid flags, ``L_a``, the leads and the
previous beat are flops. When ``T`` leaves, the lane reads its entry and
clears the valid flag. A beat that completes ``T`` in its own decision cycle
would be written and read at one address in that cycle, which the
register-file macro leaves undefined, so it passes the buffer in a bypass
register instead.

The output stage takes the entry, or count 0 with every lane erased when the
beat was not stored, and replaces the lanes below ``D_LANE`` with the upper
lanes of the previous beat, or erased lanes when that beat is missing. It
registers the aperture's counts, mask and absent flag, counts the absent run
up to ``AP_ABSENT_RUN`` and raises the run event once when the count reaches
it. An aperture that is not enabled gives count 0 with every lane erased and
is never absent.

Timebase and output
===================

The shared part defines ``T`` from the first beats after a restart, taking
the earliest delayed number among the lanes that present one in that cycle.
It forms the distance of every lane's delayed and undelayed number from every
other lane's delayed number in parallel, so that the choice of the earliest
lane only selects among them.
``T`` leaves when every lane lets it or one lane forces it, once a cycle at
most, and the lanes are told in the same cycle. The decision falls in the
second cycle after a beat is taken, the buffer is read in that cycle, and the
lanes are merged in the next one and registered on the output, which gives
``COMBINE_LAT``. The late events are delayed to the same timing, and the
absent events are the absent flags of the beat on the output.

Restart
=======

The restart pulse runs down a chain of four registers beside the beats, and
each stage clears its own state when the pulse reaches it. The compare stage
forgets ``T``, the decision stage clears the valid flags, ``L_a`` and ``T``,
the output stage drops the previous beat, and the absent runs and
``o_absent_now`` are cleared last. Beats taken up to the restart cycle are
thus handled with the old configuration through every stage, and the first
beats that meet the cleared state are those taken after it, which the input
stage has already prepared with the new enable mask and delays. No stage needs
a flush of the buffer RAM, because every entry is void without its valid
flag.

Assertions check that a beat in the window meets a held entry only when the
entry holds its own number, so no held beat is written over, and that every
entry leaves with the number it was stored with and lies in the window while
held. A beat that follows its aperture's last number by one, with the
undelayed lead under ``AP_FORCE_BEATS`` and a delay under ``AP_FORCE_BEATS``
beats, must land in the window, and the force must keep that lead under
``AP_FORCE_BEATS``. Further assertions check that the output numbers are
consecutive between restarts, that ``T`` is defined once per restart, and that
the inputs are ready exactly when the unit is out of reset.

Skew buffer mapping
===================

An aperture's skew buffer holds 5,120 bits, above the 4,096 from which
``apz_ram_1r1w`` maps an array to register-file macros. At 80 bits one entry
fills a macro word, so nothing is packed, and ``apz_ram_pkg`` picks
``fakeregfile_64x64``: two macros side by side cover the buffer with less
placed area, halos included, than four ``fakeregfile_32x46`` or two
``fakeregfile_128x64``. The shipped build has eight (see `Memories`_).

Ingest and sync
***************

The ingest takes the combined stream of the aperture combiner, or in loopback
the encoder's stream, finds the marker, runs the sync states of the code and
decoder specification and forwards the beats of accepted codewords to the
compressor. A combined beat carries the counts and erasure masks of all four
apertures, and the top level presents every aperture at or above
``N_APERTURE`` as not enabled (count 0, every lane erased). The encoder's
stream becomes aperture 0 with the other three not enabled. The combined
stream has no ready, and the ingest takes every beat it offers.

Beats pass an input register and then the correlator ``apz_ingest_corr``, a
transposed delay line of 256 stages of 6-bit partial sums, which covers the
256-beat marker at M = 128. Each stage adds the fired flag (nonzero count,
lane not erased) of the one lane that the marker table of the current order
places at that distance. A lane fired when its count is nonzero and it is not
erased in any of the four apertures, so a disabled aperture, being erased
everywhere, never adds a hit. The taps are constants computed from the marker
tables, and the stage at the marker length of the current order starts from
zero. A fill count masks the stale sums after a restart until a whole marker
length has been shifted in, so the chain itself needs no reset. Two register
stages later the correlator delivers each beat with the acquisition and lock
hits of a marker that ends at that beat.

The sync machine keeps the frame position of the current order and decides at
a codeword's first beat whether it is stored, dropped or ignored. It is stored
when a job accepts (a valid descriptor of the same order) and the channel
store reports a free buffer and room for another accepted codeword
(``i_buf_free``), and ``o_cw_start`` then reserves a buffer and a record.
Otherwise the codeword is dropped whole and counted. A hit that
enters VERIFY at a new position while a codeword fills at the old one ends
that codeword with ``o_fe_lost``. The pulse goes to the compressor, behind the
codeword's last stored beat, and also straight to the channel store, which
frees the codeword's buffer for the first beat after the hit. In loopback the encoder's stream is held
before the first beat of a codeword while no channel buffer is free. It is held
in SEARCH as well, because the first beats of the codeword behind a marker are
already in the correlator pipeline when the marker's hit is seen, so the first
codeword after a sync restart at a new M could not otherwise be held.

An early hit in LOCK between two codewords keeps the old marker position as a
count of beats from the new one, and the VERIFY state checks ``LOCK_THR``
there once. A hit sends the machine back to LOCK with the frame position of
the old marker and discards the provisional codeword, whose remaining beats
are not forwarded.

An early hit while a codeword fills in LOCK, its last beat included, leaves
the codeword filling. The machine keeps the hit (``kept_r``, the last one if
there are several) with the frame position that the expected beat will have
behind it and the number of the marker's first beat. A hit at the expected
position drops the kept hit. A miss there enters VERIFY at the kept position,
counts one loss and no miss, and writes ``MARKER_BEAT`` with the kept number.
VERIFY's codeword start is then already past, so the first codeword at the new
position starts after VERIFY's check, in LOCK. The kept hit is dropped
whenever the machine leaves LOCK.

In VERIFY a hit at ``ACQ_THR`` on any beat but the check beat is acted on as a
re-acquisition, unless a check of an old position is still pending. The
provisional codeword is discarded, whether it still fills or waits for the
check, and the frame position starts again at the new marker. The old check
beat becomes a pending check as for an early hit in LOCK, with a flag
(``recheck_moved_r``) that makes a hit there count a lock and a miss count no
loss. Every discard
concerns the codeword of the last reservation, and ``o_fe_discard`` goes both
to the compressor and straight to the channel store, like ``o_fe_lost``.

A restart clears the correlator's fill count and puts the machine in SEARCH.
The combiner's restart pulse runs through a delay line of ``COMBINE_LAT + 1``
stages and then acts as a change of input does, but only while the combined
stream is selected, so the last combined beat of the old configuration is
handled before it. ``MARKER_BEAT`` is written with the beat number of the
marker's first combined beat whenever sync acts on a hit, never on the
encoder's stream, and is cleared when the delayed restart acts, which wins
over a hit in the same cycle.
A change of ``i_cfg_loopback`` restarts in the cycle in which the first beat
of the new input is taken, so the beat already in the input register is the
last one that the clear masks. A change of PPM order at the head job restarts
at once unless an accepted codeword fills or a descriptor take is pending. An
accepted codeword instead finishes at the old order. The machine works out,
from its own position and the beats in the correlator pipeline, when the next
beat to enter the correlator is the one after the codeword's last beat. It
then switches the correlator's order (``corr_mode_r``) and arms
``i_restart``, which starts the fill count at one with that beat instead of
clearing it. The sync order follows when the codeword's last beat has been
processed, and for one cycle a hit is ignored, because the beat behind a
codeword that a re-acquisition ended early may still carry a hit of the old
order.

Beats leave on registered ``o_fe_*`` outputs with the beat index inside the
symbol and the first and last flags of the symbol and the codeword. Three
codeword events travel with them in order: commit (with the descriptor),
discard and lost. The descriptor is also shown from the codeword's first beat,
so the compressor scales the counts with the job that accepts the codeword.
The absent flags of the combined beats are gathered from the beat after the
marker to the codeword's last beat and leave with the last beat or with the
lost event as ``o_fe_absent``.

The ingest pulses ``o_desc_take`` only in a cycle with ``i_desc_valid`` high
and stores the descriptor shown in that cycle. A locked codeword is taken a
few cycles after its first beat, and a provisional one when VERIFY passes. A
provisional codeword that fails VERIFY, or whose job stops accepting, is
discarded and takes no descriptor, and neither does a dropped codeword. Two
takes are at least three cycles apart, which gives the job manager time to
advance the sequence number, and an assertion checks it.

Compressor
**********

``apz_pstat`` reduces every PPM symbol to the pairs, erasure spans and overflow
flag of the code and decoder specification, section "Partial statistics". It
takes one combined beat a cycle. Each beat waits three cycles and then passes
five stages.

#. Each count is multiplied by its aperture's scale, taken from the
   descriptor shown when the codeword's delayed first beat arrives. A commit
   reaches the compressor at most three cycles after the first beat, so by
   then the descriptor of the job that commits the codeword is shown, also
   behind a provisional codeword. A provisional codeword shows the head job
   at its first beat, which stays in force until its commit.
#. The four products of a lane are summed and saturated to the 12-bit pair
   metric, and the lane's fired flag and the erased lanes of each aperture are
   registered.
#. Each fired lane is ranked against the other fifteen, a lower lane winning a tie,
   on a 13-bit key (a used bit above the metric, so that a fired slot of
   metric 0 still ranks above an unused entry), and one-hot selects are formed
   for the first ``NZ_MAX`` ranks. The first and last erased lanes of each
   aperture are found at the same time.
#. The selects build the beat's own sorted pair list with full slot numbers
   (beat index and lane) and the beat's four erasure spans.
#. The beat list is merged into the running list of the symbol by a rank merge
   of two sorted lists, in which the older list wins ties because it holds the
   lower slots. The spans are widened, and the count of fired slots saturates
   at ``NZ_MAX + 1``, which sets the overflow flag. A span from the first slot
   of the symbol to its last is dropped as the symbol leaves.

A symbol leaves on its last beat together with the running count of
overflowed symbols of its codeword and, on the codeword's last symbol, its
absent apertures. The codeword events are delayed by the same eight cycles, so
they stay in order with the symbols. The descriptor of each commit waits in one
of two registers, because only a provisional commit and the one behind it come
closer together than a codeword.

Channel store
*************

``apz_chstore`` holds three codeword buffers of compressed symbols. One buffer
fills while the other two hold codewords that are being decoded.

Every symbol is coded with its own SECDED word (137 data and 9 check bits at
the defaults). Three symbols wait in registers and the fourth completes a row,
which is written in one access, so row ``r`` holds data symbols ``4r`` to
``4r + 3``. Each buffer is one ``apz_ram_1p`` of 945 rows. The filling buffer
only writes and a bound buffer only reads, and an assertion checks that no
buffer is read and written in one cycle. Each buffer is in one of four states.

=========  ====================================================================
state      meaning
=========  ====================================================================
``FREE``   may be reserved by the ingest
``FILL``   reserved, rows being written
``HELD``   last row written, waiting to be taken
``BOUND``  taken by the iteration controller, read by the inner SISO until it
           is released
=========  ====================================================================

Codewords wait in records from their reservation until the iteration
controller takes them. A record holds the codeword's buffer, a fill flag, a
commit flag, a sync-lost flag, a discard flag, the descriptor, the overflow
count and the absent apertures, and an age matrix records the reservation
order. There are ``N_CHREC`` + ``N_CHDISCARD`` (4 + 3) record slots, all
alike. At most ``N_CHREC`` records, one more than there are buffers, count as
waiting (live and not discarded, provisional codewords included), so that a
codeword ended by a loss of sync can wait beside a codeword in every buffer.
The other three slots leave room for discarded codewords until their discard
event has passed the compressor. A reservation
(``i_cw_start``) takes the lowest free buffer and the lowest free slot.
Symbols go to the oldest filling record, commits and discards to the oldest
uncommitted one, and the offer comes from the oldest record. That record is
offered only once it has stopped filling and is committed, so codewords are
offered strictly in acceptance order and never while they fill. A take binds
the record's buffer and frees the record. ``o_buf_free`` is high when a
buffer is free, fewer than ``N_CHREC`` records are accepted and a slot is
free, and counts a reservation already in flight against all three.

The offer is decoded from the next state of the records and registered, so
every ``o_rdy_*`` output leaves from a register with the value that a decode
of the present records would give. The free buffers, the waiting records
and the free slots are also counted from the next state and kept as six
flags (room for one and for two of each). Two more flags repeat whether the
last reservation's record has given its buffer back, after a loss of sync or
a discard, and whether that record still counts as waiting, so that ``o_buf_free`` is a gate from these eight flags,
``i_cw_start``, ``i_cw_lost`` and ``i_cw_discard`` and reads no record. This
is done because the clock reaches the unit's registers late once the tree is
balanced with the macros, while the port delays refer to the ideal edge
(Alpheratz-SCPPM layout, section "Results"). Assertions compare the
registered offer and flags with a decode of the present records in every
cycle. The buffer, descriptor, overflow count
and sync-lost flag carry no meaning while ``o_rdy_valid`` is low, and in the
first cycle after a reset, with ``o_rdy_valid`` low, they can differ from that
decode.

A sync loss ends the codeword of the last reservation. Its record keeps its
place in the order without a buffer, so that the provisional codeword behind
the hit can start at once. ``i_cw_lost`` comes straight from the ingest in the
cycle after the hit, and ``o_buf_free`` counts the lost codeword's buffer as
free in that cycle. The buffer is ``FREE`` from the next one. When a beat
follows the hit at once, the ingest checks the provisional codeword's first
beat in the cycle of ``i_cw_lost``, and after a gap it finds the buffer
``FREE``. The record keeps filling until the
lost event (``i_ev_lost``) arrives through the compressor, about nine cycles
later, and the codeword's symbols still in the compressor are dropped on the
way without a write. The event ends the record and brings its absent
apertures. The record is then offered with its sync-lost flag set, and the
iteration controller takes it without a decode and releases no buffer for it.
The buffer named on ``o_rdy_buf`` for such an offer has no meaning, since
another codeword may already fill it. A sync-lost record stays accepted, so
the limit of four waiting records bounds the codewords that wait in the store
with or without a buffer. A codeword is therefore also refused when four
codewords wait, which with a buffer free takes at least two sync-lost codewords
that the controller has not taken. Assertions check that a buffer has at most one owning
record, that its state matches that record, that at most one record waits for
its lost event and that such a record never completes with a last row.

A discard is handled the same way. ``i_cw_discard`` comes straight from the
ingest in the cycle after the discard, frees the buffer of the last
reservation, leaves its record without a buffer (its sync-lost flag is set
as at a loss of sync) and sets its discard flag, which takes it out of the
waiting count. ``o_buf_free`` counts the buffer
and the waiting record as free in the same cycle. A codeword that lost sync
ahead of its pending take has no buffer left when the take discards it, and
only leaves the waiting count. The record keeps its slot until the discard
event (``i_ev_discard``) arrives through the compressor and retires it, so it
is never offered. Unlike a sync-lost codeword, a discarded one can still
complete with its last row, when it was discarded within the compressor's
latency after its last beat, and it can drain beside a sync-lost one.

The ingest discards at most three codewords within the compressor's latency.
Every discard concerns a reservation made after the previous discard, and a
reservation can follow another within a few beats only when the frame
position starts again between them, at a new marker or at a revert. Once the
position has started again, VERIFY's own check and a hit between codewords in
LOCK are at least a codeword ahead, so only a move of VERIFY or a revert at a
pending check of an old position can follow within a few beats. A revert
returns to LOCK, after which the position cannot start again before the next
codeword has passed. A move that follows a restart within a few beats leaves
a check pending at the old position's check beat, one frame after that
restart, and no further move comes before it. The position therefore starts
again at most twice within a few beats, and at most two codewords are
reserved and discarded behind the first discarded one. At the reset
thresholds this happens, for example, with a move on the beat before VERIFY's
check beat, a miss at that check beat, where a codeword of the new position
starts and is reserved, a second move on the next beat and the end of the job.
Assertions check that no more than ``N_CHDISCARD`` discarded records wait for
their events and that a slot is free whenever the waiting count allows a
reservation, so the slots never drop a codeword.

Each symbol is registered ahead of the check-bit encoder, and a row is written
into its RAM in the cycle after its last symbol, from the three coded symbols
gathered before it and the coded last one. The buffer and record states still
change in the cycle of the last symbol. A row that completes in the cycle of a
sync loss or a discard is therefore written in the next cycle, into a buffer
that may already be reserved for the next codeword. That codeword writes every
row of its own symbols before it can be bound, and the inner SISO reads no
other row, so the stale row is never read. A buffer can be bound two cycles
after its last symbol at the earliest, after its last row is written, which an
assertion checks.

A row read takes one cycle in the RAM. The row of the addressed buffer is
registered, and its four symbols are then corrected and registered, which
gives ``CHS_RD_LAT``. The register ahead of the decoders keeps the macro clock
tree and the macro outputs out of the decoding cycle. The channel fetch
credits a row when it requests it, so ``CHS_RD_LAT`` may not exceed
``ILV_RD_LAT``, which the fetch checks when it is built. A corrected or detected error
raises ``o_ecc_sec`` or ``o_ecc_ded`` with ``o_ecc_buf`` in the cycle of the
data, once per row read. An armed injection flips code bits 3 and 5 (two data
positions) of the first symbol of the next row whose last symbol arrives after
the arm.

The inner SISO reads only rows of a bound buffer and only rows of the
codeword's own symbols (945 rows at M = 16, 756 at 32, 630 at 64 and 540 at
128), and assertions check both. ``o_rdy_*`` offers one codeword at a time
with its descriptor (whose ``absent`` field the store fills in), overflow
count and sync-lost flag, and the offer stays
stable until it is taken. ``i_rel_valid`` returns a bound buffer to ``FREE``.
The iteration controller releases a buffer only after the SISO has finished
or acknowledged a cancel.

Inner SISO
**********

``apz_inner_siso`` runs one inner pass over a codeword on 64 slot lanes. The
codeword is split into ``64 / M`` segments (four of 945 symbols at M = 16, two
of 1,512 at 32, one of 2,520 at 64 and one of 2,160 at 128), and every segment
advances one symbol a cycle in lockstep. At M = 128 a symbol takes two cycles,
one for each half of its 128 input words.

Forward path
============

The pass controller ``apz_inner_ctrl`` has the states IDLE, INIT, RUN, DRAIN
and DONE. In RUN it reserves one symbol of every active segment whenever all
segment queues hold one (every other cycle at M = 128) and sends the
extrinsic read for it. The symbol and its priors arrive together
``ILV_RD_LAT + 1`` cycles after the reservation. The first inner pass of a
codeword sends no extrinsic read and uses zero priors.

``apz_inner_fetch`` keeps a queue of three rows per segment and fetches rows
round-robin over the active segments, one row a cycle. A credit count per
segment tracks the symbols fetched and not yet reserved. A segment that starts
inside a row (segments 1 to 3 at M = 16) is credited only with its own symbols
of that row.

The forward path has 13 pipeline stages ahead of the recursion loop.

=====================  ======  ==================================================================
module                 stages  work
=====================  ======  ==================================================================
``apz_inner_lanes``    4       Per lane the slots of the two edges (the state-0 slot and its odd
                               neighbour for state 1) are matched against the pairs and the four
                               erasure spans. The mask of spans that hold a slot selects its sum
                               of erasure metrics from a 16-entry table that the pass controller
                               forms from the job's ``E_a`` at the start of the pass. The pair
                               metric and that sum are added and saturated to 12 bits, and the
                               gammas are formed with the prior sum of every input word. Each
                               16-lane group with its segment select and prior sums is an
                               ``apz_inner_lanegroup``.
``apz_inner_sgtree``   6       Maxstar tree by state and parity. Levels 1 to 3 work inside a
                               16-lane group (``apz_inner_sggroup``, one per group). In
                               ``apz_inner_sgjoin`` level 4 joins two groups at M = 32 and
                               above, level 5 all four at M = 64, and level 6 the two halves
                               at M = 128 from a holding register.
``apz_inner_prep``     3       Super-gamma differences, clamped so that the loop stays exact,
                               and the loop parameters of alpha and beta.
``apz_inner_rec``      loop    One step a cycle per segment,
                               ``d' = sat(ofs + F(d + arg1) - F(d + arg0))`` with
                               ``F(x) = maxstar(0, x)`` from a small table.
=====================  ======  ==================================================================

The inner trellis has two states, so each recursion carries one saturated
difference. Everything that does not depend on the previous metric is formed
ahead of the loop. An argument beyond the table range moves its excess into
the offset, which is exact because ``F`` is linear or zero there.

Window and boundary stores
==========================

The window store ``apz_inner_wstore`` holds two windows of 32 steps. Each
entry carries, for all segments, the compressed symbols, the 16 priors, the
beta loop parameters and the alpha entering the step. The symbols and priors
are delayed to the loop stage and written together with alpha, so the
backward pass needs no super-gamma tree of its own. The forward pass writes
one window while the backward pass reads the other, and an assertion checks
it.

When the forward loop finishes a window, the backward pass runs over it in
descending order. A short last window can finish before the backward pass of
the window ahead of it, and then waits once. The backward pass reads an entry,
runs the beta loop on the stored parameters and forms the edge gammas again
with a second ``apz_inner_lanes``. ``apz_inner_exttree`` (9 stages) adds alpha
and beta to every edge, joins the two states of each input word, builds the
trees over the words with each bit at 0 and at 1, and writes
``P(1) - P(0) - prior`` saturated to ``LLR_W`` bits. Extrinsics are written in
beta order, one symbol of every segment a cycle.

Both trees are split so that every part can be laid out alone. One
``apz_inner_extgroup`` per 16-lane group forms the edge values and levels 1
to 3 in 5 stages, and ``apz_inner_extjoin`` holds levels 4 to 6, the output
stage and the valid and prior delays. The join picks the node of each
extrinsic lane with the lane map of ``apz_pkg``, evaluated at elaboration for
every mode and selected by the mode at run time, so the tree contains no
divider. The groups pick their segment's alpha and beta the same way.

The boundary store ``apz_inner_bstore`` keeps, per slot, the beta at every
window start of every segment and the alpha at every segment start. Beta has
one bank per segment position, sized for the longest segment that can use it
(79, 48, 30 and 30 windows). A window's initial beta is the next window's entry
from the previous pass. The last window of a segment reads the first entry of
the next segment's bank, which the current pass has already written, and the
codeword end reads 0. Alpha at the trellis start is state 0 known, and alpha
at another segment start is the end of the previous segment in the previous
pass, or 0 at the first pass.

Control and cancel
==================

A start is taken in IDLE. On a cancel the controller stops the reservations
and reads in the same cycle, stops the extrinsic writes, resets the forward,
backward and extrinsic pipelines one cycle later, and waits
``ILV_RD_LAT + 1`` cycles for the reads in flight before it enters DONE.
``o_done`` is high in the DONE state, while ``o_busy`` is still high, and the
next start is taken in IDLE one cycle later, as Pass control gives.

Interfaces
==========

Row reads follow the channel store contract. An extrinsic request carries the
slot, the mode and, per segment ``t``, the absolute data-symbol index
``o_il_rd_sym[t]``. LLR lane ``n`` belongs to segment ``t = n div m`` and bit
``i = n mod m`` (lanes ``4t + i`` at M = 16, ``5t + i`` at 32, ``i`` at 64 and
128), so the inner position is ``y = m * sym[t] + i``. Unused lanes are
ignored on reads and masked on writes. Read data returns ``ILV_RD_LAT``
cycles after the request, and a write takes effect for a read made one cycle
later. At M = 128 a symbol is read once and written once, on 7 lanes.

Outer SISO
**********

``apz_outer_siso`` runs one outer pass with ``N_OUTER`` window engines on the
4-state trellis. Engine ``e`` takes trellis steps ``L * e`` to
``L * e + L - 1`` with ``L = ceil(T / N_OUTER)``, the last engine takes the
rest, and all engines advance one step a cycle in lockstep.

Structure
=========

``apz_outer_ctrl`` has the states IDLE, RUN and DRAIN. It sends one read
request a cycle with the engine-local step ``j``, from 0 to ``L - 1``. The
data returns ``ILV_RD_LAT`` cycles later, is registered in each engine and
feeds the forward recursion, which also writes the step into the engine's
window store. Once window 0 is stored, the backward sequence runs the windows
in ascending order, each in descending steps, one window behind the forward
recursion. Its pipeline writes the boundary beta three stages and the
extrinsics and decisions six stages after the window store read. The pass
finishes when the last window has left that pipeline, and ``o_done`` is
registered in the cycle in which ``o_busy`` falls.

Each ``apz_outer_engine`` contains these parts.

* An input register for the two LLRs and the two inner positions of its step.
  A punctured ``c0`` enters as 0.
* The forward ``apz_outer_recursion`` with its ``apz_outer_acs`` step.
* A window store of two windows, each entry holding the two priors, the two
  inner positions and the alpha entering the step.
* The backward ``apz_outer_recursion``.
* The eight edge values, a two-level maxstar tree (8 then 6 nodes), and an
  output stage that forms the two extrinsics, saturates them to ``LLR_W`` bits
  and decides the info bit (1 only for a positive APP).

The recursion keeps three differences to state 0. ``apz_outer_acs`` forms the
branch terms (sums, differences and their negatives of the two priors) ahead
of the loop, picks the larger candidate of each pair, adds the two table
corrections after the pick and saturates to ``SM_W``. One step closes in one
cycle.

``apz_outer_bound`` keeps the boundary values per slot. Alpha at each engine's
start is the end of the previous engine in the previous pass (registers), with
state 0 known for engine 0 and 0 at the first pass. Beta at every window start
of every engine sits in one RAM row per window, read one cycle ahead at the
next window's address, so a window's initial beta is the previous pass's value
at its end. The last window of an engine takes the first-window beta of the
next engine from the current pass, and the last engine starts from state 0
known at the trellis end.

The engines share one window count. ``GEOMETRY_OK`` in ``apz_outer_pkg``
rejects a build in which the last engine would have fewer windows, and
requires an even ``L`` at rate 2/3 so that step pairs never straddle engines.
At the defaults ``L`` is 945 (30 windows) at rate 1/2 and 1,260 (40 windows)
at rate 2/3. ``make test-outer`` checks every complete pass against a bound of
``L + WIN_LEN + 24`` cycles from the start to ``o_done``. It reports the outer
pass with 8 engines at 989 cycles at rate 1/2 and 1,304 cycles at rate 2/3.

A cancel in RUN stops the read sequence in the same cycle and clears the
forward and backward pipelines, so no write follows. The controller then
waits in DRAIN for the reads in flight and raises ``o_done`` with ``o_busy``
low ``ILV_RD_LAT + 1`` cycles after the cancel. ``make test-outer`` checks the
acknowledgement against ``ILV_RD_LAT + 4`` cycles.

Interfaces
==========

The outer side of the extrinsic memory follows this step sequence.

* The read step ``o_ol_rd_step`` starts at 0 in every pass and rises by
  exactly 1 per request, because the memory's address generators step
  incrementally and assert it.
* For engine ``e``, step ``j`` is trellis step ``L * e + j``, with coded bit
  ``[0]`` = ``c0`` and ``[1]`` = ``c1``.
* ``i_ol_rd_use[e][b]`` is 0 for a punctured ``c0`` (rate 2/3, odd steps) or a
  step past the engine's last, and the LLR then reads as 0.
* ``i_ol_rd_pos[e][b]`` is the inner position of the coded bit. It is kept in
  the window store and returned with the write, where ``o_ol_wr_mask`` selects
  the entries written.

Decisions leave with the extrinsic writes on ``o_dec_valid`` with the decision
buffer, the step ``j`` and one bit per engine. Bit ``e`` is the decision on
trellis step ``L * e + j``, and ``o_dec_use[e]`` is 0 for a step past the
engine's last. Steps arrive in the beta order of the windows (descending
inside a window, windows ascending), and every step of every engine is written
exactly once in a complete pass.

Extrinsic memory
****************

``apz_ileave`` holds the extrinsics of two codeword slots in inner order. It
serves the inner side directly and the outer side through the interleaver.
Inner position ``y`` sits in bank ``y mod B`` at address ``y div B``, with
``B`` = 16, or 48 in the ``N_OUTER`` = 16 build. Every entry carries its own
SECDED code (7 data and 5 check bits at the defaults).

Each of the four request streams (inner read, inner write, outer read, outer
write) passes three stages.

#. Positions, banks and codes. ``apz_ileave_lanes`` turns the symbol indices
   and mode of an inner request into 16 lane positions, and
   ``apz_ileave_qpp`` generates the outer read positions. Writes are SECDED
   coded. An armed injection flips code bits 3 and 5 (two data positions) of
   the lowest written lane, inner side first.
#. Bank crossbars. ``apz_ileave_xbar`` routes each lane to its bank by a
   one-hot and-or select and flags two lanes on one bank. Each slot and bank
   has its own ``apz_ileave_wbuf``, an ``apz_ram_1r1w`` array behind a small
   write buffer, so a bank takes one read and one write a cycle.
#. Return crossbars and correction. Read data is routed back to its lane,
   corrected and registered. Unused lanes and outer entries without their use
   flag return 0, and the outer side also returns each entry's inner position.

This gives ``ILV_RD_LAT`` on both sides. A read sees every write made in an
earlier cycle, whether that write has reached the RAM or still waits in the
write buffer.

The outer address generators keep ``pi`` and its increment per engine in
mixed radix (bank address and bank), so each update is two small adds with
wrap and no division. Rate 1/2 uses two generators per engine (``x = 2t`` and
``2t + 1``, advancing by 2), and rate 2/3 uses three (``3q``, ``3q + 1`` and
``3q + 2`` of a step pair). Step 0 of a pass restarts every generator from
per-engine constants. With 48 banks the bank split divides by 3 with a
constant multiply and shift.

Errors found on reads are reported with their slot, one event a cycle. When
both sides have an event in one cycle the grant alternates, and the other side
waits in a pending register.

The banking keeps every access set of one cycle in distinct banks, as the code
and decoder specification shows in section "Extrinsic memory layout", and
assertions check every crossbar for conflicts and that the two sides never use
one slot at once. The checker ``apz_ileave_check`` tracks in simulation that
every entry is read in a pass before it is written, and that an inner write
goes to an entry that the same lane read for the same symbol. The second rule
catches a write moved onto an entry that the pass has already read, which at
M = 16 can be any entry of another segment up to the symbol being read. The
checker is kept with the testbenches in ``dv/tb/ileave`` and bound into
``apz_ileave`` by every testbench that holds the extrinsic memory. It computes
the entry positions from the bank and address of each lane in the first stage,
and the pass starts and the symbol of each lane from the request ports. A
first inner pass reads nothing, so it is not checked. Its first write is told
apart from that of a pass that reads by the inner reads of the slot. A pass
that reads is still reading when it writes for the first time, while a first
pass runs its forward recursion over a whole window without reads before its
first write. A first write with no inner read of the slot in the last
``WIN_LEN`` cycles therefore starts an unchecked pass, also when it follows a
pass that was cancelled after some reads and before its first write.

Packed banks
============

In the 16-bank build a bank holds 945 entries of 12 bits, which the
register-file tiling places four to a word of ``fakeregfile_128x64`` (address
``a`` in word ``a div 4``, lane ``a mod 4``). The macro leaves a read
undefined while a masked write changes another entry of the same word in that
cycle. Both sides would do this many times a pass, because the reads of one
window and the writes of the window before it run in the same cycles
(``test-ilv-check`` counts these meetings over its runs below). The write
buffer of ``apz_ileave_wbuf`` makes them impossible for any schedule, and the
macro model of simulation and its assertion would flag one that got through.

Every write is parked in the buffer first. The lowest parked entry goes to
the RAM, or, when the read of that cycle is in its word, the lowest entry of
another word. Both candidates are chosen from the buffer's flops alone, so the
late read address only selects between them, and a cycle writes to the RAM
whenever any parked entry lies outside the word being read. A write to an
address that is already parked replaces that entry's data, and any other
write takes the lowest free entry. A read of a parked address takes the parked
data, registered beside the RAM output. The buffer has five entries (the four
entries of a word plus one). Five is enough because a cycle that moves nothing
to the RAM has every parked entry in the word being read, which holds at most
four distinct addresses, and at most one write arrives per cycle. So the
buffer never holds more than five, and an assertion checks it. With no reads
the buffer empties at one entry a cycle.

``test-ilv-check`` runs a C model of this buffer on every bank for inner,
outer and inner passes run back to back on one slot, at every M, both rates
and 4, 8 and 16 engines, with the writes of each window starting 0 to 63
cycles after its forward pass. It checks that no RAM write meets a read of its
word, that every read returns the last data written, that the buffer never
overflows and that it is empty after each pass. At most two entries are in use
there. The same checks pass under random reads and writes crowded into three
words of one bank, which fill up to four entries. The 48-bank build keeps its
banks of 315 entries in flops, where nothing is packed, and the check runs it
as if it were packed like the 16-bank build.

A buffer costs five entries of address, code and valid bit and a registered
bypass, 128 flops at the defaults, in each of the 32 banks. A write reaches
the RAM one cycle or more after it enters the bank stage.

Iteration controller
********************

``apz_iterctl`` binds ready codewords to an extrinsic-memory slot and a
decision buffer, runs their passes, checks the CRC after every outer pass,
applies the stop rules and hands the results to the DMA in acceptance order.

Contexts and passes
===================

Codewords are held in four contexts kept as a ring in acceptance order, two
decoding and the rest waiting for a resource or for the DMA. A context has the
states WAIT_INNER, INNER, WAIT_OUTER, OUTER, CHECK and DONE, and holds the
descriptor, the channel buffer, the slot, the decision buffer, the iteration
count and the result flags.

A ready codeword is taken when a context is free and either it needs no
decode (sync-lost, or of an aborted job) or a slot and a decision buffer are
free. A sync-lost codeword has already given its channel buffer back, so its
context goes to DONE without a release, and an assertion checks that no
release goes out for it. An aborted codeword taken without a decode releases
its buffer as usual. Each SISO is started on the oldest context waiting for it whenever the
SISO is idle. An outer pass also waits until the decision-buffer logic is
idle, so the CRC of the previous outer pass is complete. A codeword alternates
inner and outer passes, starting with inner, so with two codewords bound the
two SISOs work on different codewords.

After the CRC result a context goes from CHECK to DONE on a CRC pass with
early stopping, at the iteration limit or when a stop is pending, and
otherwise back to WAIT_INNER. A double-bit error (matched by channel buffer or
by slot), an abort of the codeword's job or the watchdog sets a stop. A stop
cancels a running pass with a level on ``o_in_cancel`` or ``o_out_cancel``
until the SISO is done, and ends a waiting codeword at once. An abort or a
watchdog expiry that comes in the cycle in which an outer pass reports done,
or while the context is in CHECK, does not set the stop. It is held for the
context until the check instead. A pass that ends the decode then keeps its
result, and otherwise the check sends the codeword to DONE with its flag
instead of back to WAIT_INNER. Extrinsic ECC events during the first inner
pass are ignored, because that pass does not use the memory's contents.

The watchdog counts per slot from the binding of a codeword. A cancel that is
not acknowledged within 1,024 cycles raises ``o_wdog_stuck``, which stays high
until the next datapath reset.

Codewords that are accepted but not yet taken sit in the ingest, the
compressor or the channel store, where the contexts cannot see them. The
controller therefore keeps a queue of its own with one entry for each of them,
pushed from ``i_accept`` with the job id in the cycle of the descriptor take
and popped when the codeword is taken. An abort marks every queued entry with
its job id. A codeword accepted in the cycle of the abort pulse is pushed
unmarked, because its descriptor was taken after the abort write. A codeword
whose entry is marked, or which is taken in the cycle of an abort of its id,
is taken without a decode and reported aborted. Codewords in a context are
stopped by the job-id match on the context. The queue has ``N_CHREC`` (4)
entries, because the channel store lets at most ``N_CHREC`` codewords wait,
and an accepted codeword counts there from its reservation until the take. Aborted ids with sequence
boundaries would need an entry for every id that software aborts while a
codeword waits, which is not bounded, so the marks are kept per codeword.

Decision buffers and CRC
========================

``apz_decbuf`` collects the decisions and checks the CRC. Each engine gathers
the 32 decisions of a window, which arrive descending, and pushes the window
into a two-entry queue. One window a cycle is taken, lowest engine first. It
is written into the decision buffer, where it lands in one or two 128-bit
words kept as even and odd word arrays, and it runs through a 32-bit
``apz_crc32_step``. Each engine's segment is checked as if padded to whole
windows with a zero preset, and the segments are joined in engine order by a
multiplication with ``x^L`` as a constant GF(2) matrix. The preset enters as
one constant in the final compare, and the CRC input of the last window stops
before the tail bits. The result is known once the last window of the last
engine has been taken.

The DMA reads a decision buffer in 128-bit words with ``DEC_RD_LAT``. The read
stage reverses the bits of each byte, so word ``w`` holds user bytes ``16w`` to
``16w + 15``, byte ``16w + b`` in bits ``8b + 7`` to ``8b`` and each byte's
first info bit in its bit 7.

Completion
==========

The oldest context is offered on ``o_cmp_*`` as a ``cw_result_t`` once it is
DONE and its channel buffer release has gone out. Releases go out one a
cycle. Completions leave strictly in acceptance order, so a younger codeword
that finishes first waits in its context and keeps its decision buffer.

``has_data`` is set when an outer pass completes and its CRC has been checked.
It is cleared when an outer pass is cancelled, because the buffer then holds
decisions of two passes, and it is never set for a codeword taken without a
decode. When a result with ``has_data`` is handed over, its decision buffer
passes to the DMA, which returns it with ``i_dec_free_valid`` after the
record's status write. A result without ``has_data`` holds no buffer at the
DMA, and the controller frees its decision buffer at the hand-over.
Assertions check that the DMA reads and returns only buffers it holds.

Encoder
*******

``apz_encoder`` turns user frames into the slot stream of the code and
decoder specification in four stages.

#. ``apz_encoder_input`` takes a beat into a register, passes the bytes before
   the first cleared ``TKEEP`` bit, pads or cuts the frame to its length, runs
   the CRC over the data and fill bits and appends the 5-byte trailer of fill,
   CRC and tail bits. Info bits wait in a 24-bit queue. After a soft reset the
   rest of an interrupted frame is taken and dropped up to its ``TLAST``,
   because the open-frame flag lives in the hard domain.
#. ``apz_encoder_coder`` runs the (5,7) code two trellis steps a cycle at rate
   1/2, and two or three in a three-phase pattern with the puncturing at rate
   2/3. Either way it emits four coded bits a cycle, which go to four banks
   because ``pi(x) mod 4 = x mod 4``. The bank entry of ``pi(x) div 4`` is kept
   per bank as a row and bit address and advanced incrementally.
#. ``apz_encoder_buffer`` holds two halves of four banks of 64 rows of 64 bits,
   with one bit-masked write per bank a cycle and one row of every bank read a
   cycle. A full half belongs to the reader and an empty one to the writer, and
   the frame's mode, pulse count and length flag are stored with the half.
#. ``apz_encoder_mapper`` reads the rows in inner order, pushes eight inner
   bits at a time into a 24-bit queue, accumulates ``m`` bits a symbol and maps
   the accumulated word to its slot through the inverse anti-Gray label. The
   32 marker symbols come from the marker table. A symbol register spans
   ``M / 16`` beats, and a skid register and an output register in the hard
   domain keep the AXI4-Stream rules across back-pressure and soft reset.
   While the job manager's soft reset is in progress no new beat is loaded
   into the output register, so the stream ends after the beat on offer.

A half is released as soon as its last row has been read, so the coder fills
one half while the mapper empties the other. The coder needs 3,780 cycles a
codeword at either rate, within the shortest frame period. ``make
test-encoder`` checks this figure, and that with the output always ready
codewords follow each other at exactly one frame period (3,812, 6,112, 10,208
and 17,536 beats at M = 16, 32, 64 and 128) at both rates. The frame and
length-error events pulse when the codeword's ``TLAST`` beat is accepted.

Output DMA
**********

``apz_dma`` writes one ring entry per completion. It writes the frame beats
when the result has data, and then the status record once every frame
response has returned. The ring, the record layout and the bus rules are
given in the interface specification, sections "Ring", "Status record" and
"AXI4 write master".

The record sequencer has the states IDLE, SPACE, DATA, DATA_RESP, STATUS and
STATUS_RESP. SPACE waits for a free ring entry and builds the 32-byte status
image. DATA splits the frame into bursts of 16 beats and a shorter last one.
DATA_RESP waits for every frame response, and STATUS_RESP for the record's
own response, which commits the entry. The write index and the oldest
unreported sequence number then advance, the record event pulses and the
decision buffer is returned. One record is in progress at a time, while its
bursts overlap.

``apz_dma_wr`` splits each burst command into an address queue and a fetch
queue. The fetch side reads the decision buffer (or the status image) ahead
into a data queue of ``DEC_RD_LAT + 4`` beats, with credit so that a returning
word always finds room. Up to 4 accepted bursts may still owe data, and up to
8 may wait for their response. A beat already offered is held unchanged, and
beats loaded while draining go out with ``WSTRB`` cleared.

``apz_dma_resp`` keeps ``BREADY`` high from the hard reset on and counts the
outstanding and due responses. Responses still owed when the datapath reset
is released are counted off as stale and never reach the sequencer. The
record's status write and its response are tracked outside the datapath
reset, so a status response taken before the release completes its record
with the event, and a status write sent with cleared strobes completes none.
A response that counts for a record is registered once, with a flag for an
error response, and the record logic and the error event take it from that
register. The sequencer takes the same response only if the datapath was out
of reset in the cycle it arrived, which a registered copy of the datapath
reset tells.
A decision buffer is returned only for a record committed with the datapath
out of reset, and never in a reset cycle. Each burst's response
deadline is fixed when its last beat is accepted, and the deadlines wait in
order in a FIFO with a flag saying whether the check was enabled. The timeout
tests whether the oldest deadline has passed, not whether it equals the cycle
counter, because a limit lowered in flight can leave a passed deadline behind
a later one. The counter and the deadlines are 33 bits wide, so the sign of
their difference holds for any 32-bit limit. An error response or a timeout
halts the DMA.

After a soft reset the sequencer first writes a lost-to-reset record for every
sequence number from the oldest unreported one up to ``LOST_UPTO - 1``, and it
takes no completion before these are done.

Job manager
***********

``apz_jobmgr`` keeps the two-entry job queue (head and waiting job), offers
the head job's descriptor to the ingest, ends jobs, forwards aborts and runs
the soft-reset sequence. ``o_desc_valid`` is high while a head job exists,
``CTRL.ENABLE`` is set and no soft reset runs, except in the cycle after a job
end, which never offers a descriptor. The sequence number advances in the
cycle after a take. When several end causes meet in one cycle, the end is
recorded as count, abort, flush or soft reset, in that order of priority, and
the waiting job (or a push in the same cycle) becomes the head.

An abort reaches the iteration controller one cycle after the register write,
with its job id. The soft-reset sequence runs the states STOP, DRAIN, HOLD and
LOST. Acceptance is off from STOP on, and ``LOST_UPTO`` is captured at the end
of STOP. DRAIN asks the DMA to drain and waits for ``i_drained``. HOLD keeps
the datapath reset low for 4 cycles. LOST hands ``LOST_UPTO`` to the DMA and
raises the soft-done event.

Registers
*********

``apz_regs`` is the APB4 slave with the register map of the interface
specification, section "Registers". It answers every access in its first
access cycle. Read data is sampled into a register in the setup phase and
driven only in the access phase of a read. Job commands, the soft-reset start
and refused pushes act in the access cycle of the write, and the
error-injection arm pulses one cycle after its write.

Interrupt status bits set on their event inputs, and a W1C write clears only
the bits it names, with a new event winning over its own clear. ``o_irq`` is
registered from the status and the enable. The 17 error counters are
``apz_regs_counter`` instances, 32 bits wide and saturating, in which a clear
keeps the event of its own cycle. The C register header describes the same
map for software.

The aperture registers sit in ``apz_regs_ap``: ``AP_CTRL``, ``AP_DELAY0`` to
``AP_DELAY3``, ``AP_STATUS``, ``MARKER_BEAT`` and the eight saturating absent
and late counters. Every ``AP_CTRL`` write, whatever its strobes, pulses the
restart of the combiner and the ingest in the cycle after its access phase.
Registers and counters of apertures at or above ``N_APERTURE`` are not built
and read 0. ``JOB_LLR_AP1`` to ``JOB_LLR_AP3`` stay in ``apz_regs`` beside the
other job registers, and a push carries the four scales and erasure metrics.

Shared primitives and RAM wrappers
**********************************

======================================  ===================================================
module                                  function
======================================  ===================================================
``apz_maxstar``                         ``max(a, b)`` plus the 21-entry correction table,
                                        combinational, width ``W``. Callers size ``W`` so
                                        that the result never overflows, and an assertion
                                        checks it.
``apz_secded_enc``, ``apz_secded_dec``  Extended Hamming code with the check bits at the
                                        power-of-two positions and the overall parity at
                                        bit 0. The decoder corrects one error and flags
                                        ``o_sec``, or flags ``o_ded`` for two.
``apz_crc32_step``                      ``BITS`` steps of the bit-serial CRC-32 unrolled
                                        into an xor network.
``apz_fifo``                            Valid/ready FIFO of flops with a count output.
``apz_ram_1p``                          One-port RAM. One read or write a cycle, read data
                                        in the next cycle and held until the next read.
``apz_ram_1r1w``                        One read and one masked write a cycle, read data in
                                        the next cycle. Assertions forbid a read and a
                                        write of one address, or of one macro word, in one
                                        cycle, because the register-file macros leave that
                                        read undefined.
======================================  ===================================================

A one-read one-write array above 4,096 bits, or of exactly one macro's shape,
maps to ``fakeregfile`` macros through ``apz_ram_1r1w_tiled`` in every build.
With ``APZ_ASAP7_MACROS`` defined, as the synthesis flow does, the tiles are
the macros. In simulation each tile is a model of the macro that returns
unknown data for a read of a word written in the same cycle and after a cycle
without a read, so simulation runs the same packing and read hold as the
chip. An assertion in ``apz_ram_1r1w_tiled`` flags a read of a word that is
written in the same cycle. ``apz_ram_1p`` is a behavioral model in simulation
and, with ``APZ_ASAP7_MACROS``, maps arrays above 4,096 bits to ``fakeram7``
macros through ``apz_ram_1p_tiled``. Smaller arrays stay in flops.
``apz_ram_pkg`` picks the macro whose tiling has the least placed area, halos
included. The register-file tiling packs as many entries into a macro word as
fit in a power of two (``regfile_entries``) and holds the last read word in
flops, because the macros leave their outputs undefined after a cycle without
a read. Only the extrinsic memory is packed. Every other one-read one-write
array is 64 bits wide or more, or stays in flops.

Memories
********

The sizes are those of the default build, and the macro counts follow from
the tiling rules above. Queues, row gathers and pair lists are flops.

====================  ==================  ==============================  ==================================
memory                wrapper             ASAP7 mapping                   organization and size
====================  ==================  ==============================  ==================================
Skew buffers          ``apz_ram_1r1w``    ``fakeregfile_64x64``, 2 per    4 apertures of 64 entries of 80
                                          aperture, 8 in all              bits (16 counts and the erasure
                                                                          mask), 20,480 bits
Channel store         ``apz_ram_1p``      ``fakeram7_256x256``, 4 by 3    3 buffers of 945 rows of 584 bits
                                          per buffer, 36 in all           (4 symbols of 137 data and 9 check
                                                                          bits), 1,655,640 bits
Extrinsic memory      ``apz_ram_1r1w``    ``fakeregfile_128x64``, four    2 slots of 16 banks of 945 entries
                                          entries a word, 2 per bank,     of 12 bits (7 data and 5 check
                                          64 in all, flops in the         bits), 362,880 bits
                                          48-bank build
Decision buffers      ``apz_ram_1r1w``    ``fakeregfile_64x64``, 2 per    3 buffers of even and odd arrays of
                                          array, 12 in all                40 words of 128 bits (79 words
                                                                          used), 30,720 bits
Inner window store    ``apz_ram_1r1w``    ``fakeregfile_64x64``, 13       64 entries of 816 bits (two windows
                                                                          of symbols, priors, beta loop
                                                                          parameters and alpha of four
                                                                          segments), 52,224 bits
Inner boundary store  ``apz_ram_1r1w``    flops                           beta: 2 slots of 79, 48, 30 and 30
                      and registers                                       windows of 8 bits in four banks.
                                                                          Alpha: 2 slots of 3 segment starts
Outer window stores   ``apz_ram_1r1w``    ``fakeregfile_64x64``, 2 per    8 engines of 64 entries of 66 bits
                                          engine, 16 in all               (two priors, two positions, three
                                                                          alpha differences), 33,792 bits
Outer boundary store  ``apz_ram_1r1w``    ``fakeregfile_128x64``, 3       beta: 128 rows (2 slots of 64
                      and registers                                       window addresses, 40 used) of 192
                                                                          bits. Alpha: 2 slots of 7 engine
                                                                          starts
Encoder buffer        ``apz_ram_1r1w``    ``fakeregfile_64x64``, one per  2 halves of 4 banks of 64 rows of
                                          bank, 8 in all                  64 bits (3,780 bits used per bank),
                                                                          32,768 bits
====================  ==================  ==============================  ==================================

Build parameters
****************

The five build parameters are set on the compile line as ``APZ_NZ_MAX``,
``APZ_LLR_W``, ``APZ_SM_W``, ``APZ_N_OUTER`` and ``APZ_WIN_LEN``. Their legal
and tested ranges are given in the code and decoder specification, section
"Parameters". ``PARAMS_OK`` in ``apz_pkg`` rejects a build outside them, and
the outer SISO adds ``GEOMETRY_OK``.

===========  =======  ==================================  ========================================
parameter    default  make targets and values             what it sizes
===========  =======  ==================================  ========================================
``NZ_MAX``   4        ``test-frontend-pstat`` and         pairs per symbol, so the symbol width
                      ``test-inner`` at 2, 4, 8,          (60 bits), the channel store row and
                      ``make sweep`` at 3, 5, 6, 7        the inner window store entry
``LLR_W``    7        ``test-inner``, ``test-outer``      extrinsic width, its SECDED code (12
                      and ``test-core`` at 5, 7, 8,       bits) and the outer window store entry
                      ``make sweep`` at 6
``SM_W``     8        ``test-inner`` at 5, 8, 10,         alpha and beta width, the loop adders
                      ``test-outer`` at 5, 8              and the boundary stores
``N_OUTER``  8        ``test-outer``, ``test-ileave``,    outer engines, ``L``, the outer boundary
                      ``test-iterctl`` and                row, the CRC join and the bank count
                      ``test-core`` at 4, 8, 16           (48 banks at 16 engines)
``WIN_LEN``  32       every target at 32                  window length of both SISOs, their
                                                          window stores and the decision windows
===========  =======  ==================================  ========================================

The whole top is also built at both ends of the ranges together
(``test-top-params-low`` and ``test-top-params-high``).

Two more defines select the build flavour. ``SYNTHESIS`` removes the
assertion sections, which the synthesis front end cannot read, and
``APZ_ASAP7_MACROS`` maps the RAM wrappers to macros. One build ships, with
the defaults.
