Formal proofs
#############

The parts of the block where a fault shows only after a rare interleaving of
handshakes are proved with SymbiYosys at small sizes. These are the FIFO
primitive, the ownership of the channel buffers, extrinsic-memory slots and
decision buffers, the ring index and response counts of the output DMA, the
order and completeness of the status records, the time from acceptance to
the record, the time a cancel and a soft reset may take, and the pairing of
beats in the aperture combiner.

Each proof is a SymbiYosys file in ``dv/formal`` or a task of one. Proofs
that share a wrapper are tasks of one file, which names their source files
once. ``records.sby`` holds the record order proof (``order``), the record
response proof (``live``) and the reachability run of the record proof
(``cover``). ``make formal`` runs the default tasks of every file one at a
time and reports each by file and task name (``records_live``). It fails on
a missing tool, a tool error, a counterexample or an undecided proof, and it
is part of CI.

Every property of a unit is written as a concurrent assertion at the end of
its module, under ``ifndef SYNTHESIS``, so the Verilator tests check it as
well. Yosys accepts a clocked ``assert property`` of one expression only, so
an implication is written as ``!a || b``, and a previous-cycle value or a run
length is kept in a register of the assertion section that is cleared by the
reset. A property that spans two units, or that holds only under a condition
on a neighbour, is stated in the proof wrapper, where both units are visible,
and again in a checker module that the testbench binds to the units (see
Properties in simulation). Each proof has a wrapper in ``dv/formal`` that
instantiates the units, assumes a reset in the first cycle, constrains the
inputs to what the neighbouring units and the specification allow, and adds
the invariants that the induction step needs (``f_`` names). An environment
that several proofs share is a module of its own in the same folder. The
wrappers read internal state through the hierarchy and never drive it.

Method
******

Every proof runs in prove mode, which is k-induction with the ``smtbmc``
engine and the Bitwuzla solver. The base case checks every assertion on all
traces from reset up to the stated depth, and the induction step shows that
any run of that many cycles that satisfies the assertions is followed by a
cycle that satisfies them too. A pass therefore holds for traces of any
length, and the depth is the induction length, not a bound on the traces that
were checked. No proof is left as a bounded check.

A bounded response (a cancel is acknowledged, a drain ends) is proved as a
safety property. A counter in the assertion section counts the cycles since
the request, and the assertion bounds the counter. Where the bound depends on
a neighbour, either the counter counts only the cycles in which the neighbour
did not hold things up, or the assertion is waived once the neighbour has
overrun its own bound. The fairness condition is then part of the property
and needs no assumption. The record response proof is the exception. The
record path waits on five neighbours in turn, so their bounds are assumed
instead and listed with the proof. Its counter is the age of every
unreported codeword, and the induction needs a bound on the work left before
the next record that falls by at least one in every cycle (see Record
response).

FIFO (``apz_fifo``)
*******************

The FIFO is proved at a width of 4 bits and depths of 3 and 4, so both the
power-of-two and the wrapping pointer cases are covered. The wrapper tags two
pushed entries, chosen freely by the solver, with ``a`` pushed before ``b``.
It counts the entries ahead of each one as they are popped and checks that
each tagged entry reaches the head with the data it was pushed with, leaves
exactly once, and leaves after every entry pushed before it. Because the
choice is free, a lost, duplicated or reordered entry anywhere in the stream
fails one of these checks. The tagged-entry checks (``f_``) rely on the free
choice of the solver, so simulation checks the same order with a scoreboard
instead (see Properties in simulation).

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_count_range``          the count never exceeds ``DEPTH``
``a_ptr_range``            both pointers stay below ``DEPTH``
``a_ptr_count``            the write pointer equals the read pointer plus
                           the count, modulo ``DEPTH``
``a_flags``                ``o_valid`` and ``o_ready`` follow the count
``a_count_step``           the count changes by the push minus the pop of
                           the previous cycle
``a_head_stable``          a stalled head stays valid and unchanged
``f_a_head``,              a tagged entry reaches the head with its data
``f_b_head``
``f_order``,               ``b`` leaves after ``a``
``f_order_done``
``f_a_once``,              a tagged entry leaves once
``f_b_once``
=========================  =================================================

Iteration controller (``apz_iterctl``)
**************************************

The controller binds every accepted codeword to a context and, unless it is
taken without a decode, to an extrinsic-memory slot and a decision buffer. A
slot is held from acceptance until the codeword is DONE. A decision buffer is
held until the status record, and then by the DMA until the DMA returns it. A
channel buffer is held until its release has gone out. The proof runs at four
outer engines with the default three decision buffers, two slots and four
codeword contexts.

The decision buffer unit (``apz_decbuf``) is cut from the proof. Its CRC
result, its buffer number, its idle flag and its read data are free on every
cycle, so every CRC outcome and every drain time is covered. The wrapper
assumes the pass-control handshake of the SISOs as their pass controllers
drive it (``o_busy`` from the cycle after the start until the pass is
complete, ``o_done`` of the outer SISO in the first cycle with ``o_busy`` low
and that of the inner SISO in its last cycle with ``o_busy`` high), that the DMA reads and returns only decision buffers it
holds, that decisions arrive only during an outer pass and for its buffer,
that a ready codeword is held until it is taken, and that the channel store
offers, with consecutive sequence numbers, only a buffer the controller does
not hold. A codeword offered with its sync-lost flag holds no buffer, and the
buffer it names is free. It also assumes that every offered codeword was
accepted on ``i_accept`` and that no more than ``N_CHREC`` (4) accepted
codewords wait to be taken.
These assumptions are proved in the channel-buffer proof below. ECC
events, acceptances, aborts and the watchdog limit are free. The handshake of the SISOs is
assumed in the environment module ``apz_siso_env``, which the channel-buffer
and status-record proofs use as well. It also gives the wrappers the
previous-cycle start and busy flags that their invariants need.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_dec_exclusive``        no decision buffer is bound to two live
                           codewords, or bound and held by the DMA at once
``a_dec_take_free``        a codeword is bound only to a free buffer
``a_dec_writer``           the decision buffer and slot of a running outer
                           pass belong to the codeword in that pass
``a_dec_handover``         a record hands its buffer to the DMA only if the
                           DMA does not already hold it
``a_dec_returned``         a buffer returned by the DMA is free in the next
                           cycle
``a_slot_exclusive``       no slot is held by two codewords
``a_slot_inner_owner``     the slot and channel buffer of a running inner
                           pass belong to the codeword in that pass
``a_slot_passes``          the two SISOs never run on one slot
``a_slot_take_free``       a slot is bound only while no codeword and no
                           pass holds it
``a_chbuf_exclusive``      no channel buffer is held by two codewords, or by
                           a codeword and a release in flight
``a_take_in_order``        codewords are offered with consecutive sequence
                           numbers (an assumption here)
``a_cmp_in_order``         records leave with the sequence numbers of the
                           accepted codewords, in acceptance order
``a_in_cancel_held``,      a cancel stays asserted while its SISO is busy
``a_out_cancel_held``
``a_in_stop_ends``,        a pass whose codeword is stopped ends within
``a_out_stop_ends``        ``CANCEL_ACK + 1`` cycles of the stop, unless the
                           SISO left the cancel unanswered for
                           ``CANCEL_ACK`` cycles
``a_ctx_count``            the codeword count never exceeds four
``a_pend_room``,           an accepted codeword finds room in the queue of
``a_pend_offer``,          accepted codewords, an offered one is in it, and
``a_pend_clear``           entries past its count are empty
``a_cmp_stable``           a record is held until it is taken
=========================  =================================================

``CANCEL_ACK`` is ``ILV_RD_LAT + 4`` (7 cycles). A SISO ends a cancelled pass
``ILV_RD_LAT + 1`` cycles after the cancel, which ``make test-outer`` checks
against ``ILV_RD_LAT + 4``. The stop-to-end bound is therefore 8 cycles. The
case of a SISO that never answers is covered by the stuck flag, which
``make test-iterctl`` checks.

Together, ``a_dec_handover`` and ``a_dec_returned`` make every decision
buffer go to the DMA once per record and come back once. That the DMA reads
only a buffer it holds (``a_read_owned``) is an assumption of this proof and
is checked in the top-level tests.

Channel buffers (``apz_chstore`` with ``apz_iterctl``)
******************************************************

A channel buffer is free, filling (owned by the front end), held (complete,
waiting in the channel store) or bound (owned by the controller). A codeword
waits in a record of the channel store from its reservation to its take, and
owns the buffer of its record until it loses sync or is discarded. The proof
joins the channel store and the controller as they are connected in the top
level, so the offers, the releases and the ECC events are real. The buffer
memories and the SECDED decoders are cut, so the read data and every ECC
event are free. The front end is free within the rules of the channel store:
a codeword starts only with a free buffer and fewer than ``N_CHREC`` accepted
codewords (that it also finds a free record slot is proved), symbols arrive
only with a filling record, a commit or discard acts only on an open codeword,
a codeword ends by ``ROWS`` rows, and commits carry consecutive sequence
numbers. A sync loss (``i_cw_lost``) ends the codeword of the last reservation
while it fills, never with a reservation in the same cycle and never while an
earlier lost codeword still waits for its lost event. The lost event
(``i_ev_lost``) comes when the lost codeword is the oldest filling one, and
such a codeword never ends with a last row. A discard straight from the ingest
(``i_cw_discard``) concerns the last reservation while it is open, not yet
discarded and owns its buffer, filling or held, unless it lost sync ahead of
its take. It never comes with a reservation or a sync loss, or in the cycle of
a commit event for that codeword, and no later commit event reaches a
discarded codeword. A discard event retires only a discarded codeword. The
environment also states the ingest's pacing (Alpheratz-SCPPM design
description, Channel store): a discard finds fewer than ``N_CHDISCARD``
discarded records waiting for their events. A discarded codeword may still end
with a last row, and it may drain beside a lost one, so the simulation-only
flag ``discard_held_r`` of the channel store marks a record discarded while it
held a buffer, apart from one that lost sync before its discard. The commit
also drives the controller's ``i_accept``, with the job id of the committed
descriptor. The inner SISO reads rows only while it is busy, from the buffer
of its pass. The SISO and DMA assumptions are those of the controller proof.

=========================  =================================================
assertion                  meaning
=========================  =================================================
owner check, per buffer    a buffer is bound in the channel store exactly
                           when the controller holds it
``a_fill_one``             symbols go to one filling buffer
``g_check.a_write_fill``   a buffer is written only while it is filling
``a_offer_held``           only a held, committed buffer is offered
``a_read_bound``           rows are read only from a bound buffer
``a_release_bound``        only a bound buffer is released
``a_chbuf_offer_free``     the store never offers a buffer the controller
                           still holds, except with the sync-lost flag
``a_owned_once``,          a buffer is owned by at most one waiting record,
``a_owned_state``          and its state is filling or held exactly when a
                           record that was neither lost nor discarded owns
                           it, filling while that record fills
``a_lost_filling``         a sync loss frees a filling buffer of the record
                           that fills it
``a_discard_held``         a discard frees the filling or held buffer of the
                           last reservation, which is open
``a_lost_no_release``      the controller releases no buffer for a codeword
                           that lost sync
``a_drain_one``            at most one lost record waits for its lost event
``a_drain_no_last``        a lost record never gets a last row
``a_start_free``           a reservation finds a free buffer and a free
                           record slot
``a_slot_room``            a record slot is free whenever the accepted
                           count allows a reservation
``a_accept_limit``,        at most ``N_CHREC`` accepted and ``N_CHDISCARD``
``a_discard_limit``        discarded records are live
``a_discard_event``        a discard event retires a discarded record
``a_cur_flags``            the flags of the last reservation that
                           ``o_buf_free`` reads match its record
``a_take_in_order``        the store offers codewords in commit order, so
                           with consecutive sequence numbers
``a_rdy_stable``           an offer is held until it is taken
``f_abort_exact``          a codeword is taken as aborted exactly when an
                           abort of its job id came after its commit, up to
                           and including the cycle of the take
=========================  =================================================

The wrapper keeps the age relation of the store a strict order among the
waiting records, with committed records ahead of open ones, complete records
ahead of filling ones and the last reservation youngest, and ties the sequence
number of every committed, waiting record to its place in that order. For
``f_abort_exact`` it keeps a reference flag per record, set by an abort of the
record's job id while the record is committed and waiting, and cleared by the
commit. It ties the controller's queue entries, in order, to the job ids and
reference flags of the committed, waiting records. A discarded record is
kept live, open and without a buffer in a slot beside the accepted records
until its discard event retires it.

Output DMA ring (``apz_dma``)
*****************************

The DMA is proved whole, with its write engine and response tracker, at the
default burst limits (eight outstanding responses, four bursts of data ahead).
The wrapper assumes that ``RING_ENTRIES`` is at least 2 and constant, that the
software read index starts at 0 and advances by one entry, modulo
``RING_ENTRIES``, only while it differs from the write index, that
completions arrive in sequence order, and that the AXI slave responds only to
a burst whose address and last beat it has accepted. The datapath reset is
applied only while a soft reset is requested and after the write channels
have drained.

The software ring and the AXI slave are modelled by the environment module
``apz_dma_env``, which the soft-reset and status-record proofs instantiate as
well. It holds the ring assumptions and counts the write responses that the
slave still owes, once from the accepted address and once from the accepted
last beat, and the slave may respond only while both counts are nonzero. The
counts are outputs of the module, because the induction step needs them to
equal the owed and due counts of the response tracker (``f_slave_owed``).
The completion order is assumed in the wrappers of the ring and soft-reset
proofs, and the datapath reset rules in the ring wrapper only, because in the
other proofs the controller sends the completions or the job manager drives
that reset.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_ring_step``            the write index moves only on a committed record,
                           and then by one modulo ``RING_ENTRIES``
``a_ring_range``           the write index stays below ``RING_ENTRIES``
                           while the ring is enabled
``a_ring_reserved``        from the space check to the commit, the next
                           write index differs from the read index
``a_ring_full``            a commit never moves the write index onto the
                           read index
``a_pending_overflow``,    the outstanding response count of the record
``a_pending_underflow``    neither wraps nor underflows
``a_owed_overflow``,       the response tracker owes at most eight
``a_owed_underflow``,      responses, never takes a response for a burst
``a_due_underflow``,       it has not seen, and keeps its deadline queue in
``a_deadline_count``,      step with the responses due
``a_count_order``
``a_status_after_frame``   a status record starts only when the frame
                           responses are in
``a_cmp_order``,           completions and records follow the sequence
``a_record_order``         numbers (``a_cmp_order`` is an assumption here)
``a_lost_range``           a lost-to-reset record never passes the first
                           number accepted after the soft reset
``a_lost_first``           no completion is taken while lost-to-reset
                           records are due
=========================  =================================================

The burst shape assertions of the write engine (``a_aw_4k`` and
``a_aw_shape``) are removed from this proof, because their induction would
need invariants on every stored address. They are checked in simulation only,
as is the burst length check of the write engine, which keeps a queue and is
compiled out for the prover by the ``FORMAL`` define. The drain bound
(``a_drain_bound``) is proved in the soft-reset proof.

Status records (``apz_jobmgr``, ``apz_iterctl``, ``apz_dma``)
*************************************************************

Every accepted codeword must yield exactly one status record, in acceptance
order. The proof joins the job manager, the iteration controller and the DMA
as they are connected in the top level. The job manager hands out the
sequence numbers and runs the soft-reset sequence, whose datapath reset clears
the controller and the DMA datapath. The front end between a descriptor take
and the controller (ingest, compressor and channel store) is replaced by an
in-order queue of at most ``N_CHREC`` (4) codewords that the datapath reset
empties. Whether a codeword lost sync is chosen at its descriptor take, and
its offer carries that flag. Its order is proved in the channel-buffer proof. The SISOs follow
the pass-control handshake and answer in any number of cycles, the decision
buffer unit is cut as above, and the AXI slave and the software ring reads
follow the rules of the DMA proof, through the same environment module.

Codewords may end in any way the controller allows: decoded good or failed,
stopped by an abort, an ECC error or the watchdog, dropped after a sync loss,
or lost to a soft reset. Soft resets may follow one another, also while the
lost-to-reset records of the previous one are still due. The wrapper keeps the
sequence number of the oldest codeword that the front end or the controller
holds, and it asserts that every number from the oldest unreported one up to
the next to be accepted is in exactly one place: the DMA's record in progress,
the lost-to-reset range, a controller context or the front-end queue, in
number order.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_cmp_order``            a completion reaches the DMA with the oldest
                           unreported number
``a_record_order``         a record is written with the oldest unreported
                           number
``f_oldest_step``,         the oldest unreported number moves by one with
``f_oldest_hold``          every record and never otherwise, so no number
                           is written twice or skipped
``f_record_accepted``      no record is written for a number not yet
                           accepted
``a_lost_range``,          lost-to-reset records cover exactly the numbers
``a_lost_upto_seq``,       accepted before the soft reset and not yet
``a_lost_first``,          reported, before any later completion
``f_base_*``
``a_take_in_order``,       the controller takes codewords and hands on their
``a_cmp_in_order``         results in number order
``a_soft_fixed``           a soft reset takes ``DP_RST_CYCLES + 2`` cycles
                           besides its drain
=========================  =================================================

The wrapper assumes that at most 16 codewords lie between the oldest
unreported one and the next to be accepted, so that 16-bit sequence numbers
never wrap onto an unreported codeword. The pipeline holds at most nine, so
only soft resets repeated while the ring stays full can reach this. When every
codeword gets its record depends on the decode time and on software reading
the ring, and the record response proof bounds it under bounds on both. The
controller's cancel
assertions and ``a_read_owned`` are removed from this proof, because they are
proved in the controller proof or assumed there. ``make formal-cover`` runs
the ``cover`` task, which shows that both a decoded and a lost-to-reset
record are reached, at 17 and 22 cycles from reset. It took 217 s on the
loaded machine, most of it spent writing the traces, and is not part of CI.

Record response (``apz_jobmgr``, ``apz_iterctl``, ``apz_dma``)
***************************************************************

Every codeword that the job manager hands out must get its status record
within a bounded number of cycles, counted from the descriptor take to the
cycle in which the response to its status burst arrives and the ring write
index moves. The proof (``records_live``) compiles the wrapper of the record
proof with ``RECORD_RESPONSE`` defined, which excludes soft resets and adds a
bound on every neighbour that the record path waits for. Within the bounds
below, a record is written within ``B`` = 10,827 cycles of acceptance at the
proof's sizes, for every iteration limit that the registers accept.

===========================  ===============================================
assumption                   bound
===========================  ===============================================
SISO pass                    busy for at most 3 cycles, so a pass ends at
                             most 5 cycles after its start (cancelled
                             passes included)
decision buffer unit         reports the CRC of an outer pass that was not
                             cancelled within 2 cycles of its end, is busy
                             until then and idle from then until the next
                             pass
iteration limit              1 to ``ITER_LIMIT_MAX`` (16), as the
                             registers accept it
front end                    holds a channel buffer for every codeword it
                             holds that did not lose sync, and offers its
                             oldest codeword within 4 cycles
software                     moves the ring read index past a written
                             entry within 4 cycles
AXI slave                    accepts an offered address or beat within 2
                             cycles, answers a burst within 2 cycles of its
                             last beat, with ``OKAY``
registers                    ring enabled, response timeout off, no soft
                             reset
===========================  ===============================================

The bound is derived from the state of the oldest unreported codeword. The
wrapper computes an upper bound on the cycles until the next record and shows
that it falls by at least one in every cycle. If the DMA holds the codeword,
the bound is the work left in the write path, weighted by the slave bound
``S`` = 2: every beat still to be fetched costs ``S + DEC_RD_LAT + 4`` (8),
a beat in the read pipeline one less per stage, a beat in the data queue
``S + 2``, an offered beat ``S + 1`` less the cycles it has waited, a burst
address ``S + 3`` before its command and ``S + 2`` while queued, and every
burst response still owed ``S + 2``. A state constant of at most 6 covers
the state changes. A ring that is full
adds the read wait. For the largest frame (79 beats and 2 status beats in 6
bursts) this gives ``R`` = 6 + 4 + 8 × 81 + 9 × 6 = 712 cycles. The count
needs the number of beats that the write channel still owes to equal the
number that the read side still delivers (``l_beats``).

If the controller holds the codeword, every stage is bounded by the pass
length ``P`` = 3 + 2 = 5. The oldest codeword has priority on both SISOs, so
it waits for at most one pass of another codeword before each of its own.
An iteration then costs at most (``P`` + 1) + ``P`` + (``P`` + 5) + ``P`` +
4 = 30 cycles, counting the wait for the inner SISO, the inner pass, the
wait for the outer SISO and the decision buffer unit, the outer pass and the
CRC check. The bound on the oldest codeword counts 30 cycles for every
iteration that its own limit still allows after the current one, and ``G``
is taken at the largest limit. A finished codeword releases its channel
buffer within 4 cycles and its completion is taken by the idle DMA in the
next. With the offer wait of the front end, a record follows the previous
one, or the first acceptance into an empty pipeline, within ``G`` = 4 + 2 +
(4 + 1 + ``R``) + 16 × 30 = 1,203 cycles (``l_gap_phi``).

At most nine codewords are unreported (four in the front end, four in the
controller and one in the DMA), so a codeword has at most eight ahead of it.
The wrapper keeps the age of each unreported codeword by its place ``i``
after the oldest and shows that the age stays below ``B - (i + 1) G`` plus
the cycles since the last record (``l_age_order``). For the oldest codeword
this gives ``l_record_age``, an age below ``B`` = 9 ``G``.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``l_record_age``           no codeword stays unreported for ``B`` cycles
``l_gap_phi``              the cycles since the last record plus the bound
                           on the cycles to the next never exceed ``G``
``l_age_order``            the age of every unreported codeword against its
                           place
``l_beats``                the write channel owes exactly the beats that
                           the read side still delivers
``l_front_room``           the front end's codewords that did not lose sync
                           and the controller hold at most ``N_CHBUF``
                           channel buffers
=========================  =================================================

The other ``l_`` assertions keep the neighbour counters in range and tie the
write engine, the controller contexts and the CRC check to the bound. The
assertions of the record proof, of its wrapper and of the units are proved
there for every trace of its environment, which contains every trace of this
one, so this proof takes them as assumptions (``chformal -assert2assume``).
Only the ``l_`` assertions and the size check stay assertions. Soft resets
are left out because their records are written by the lost-to-reset path,
whose timing depends on how often software resets. The soft-reset bounds
below are proved separately. A hard reset clears every count.

Soft reset (``apz_jobmgr`` with ``apz_dma``)
********************************************

A soft reset stops acceptance, waits for the DMA to drain its write channels,
holds the datapath reset for ``DP_RST_CYCLES`` cycles and hands the lost range
to the DMA. The drain needs the AXI slave, so its bound counts only the cycles
in which the slave stalls neither the address nor the data channel. In such a
cycle a draining DMA moves one beat or one address, or loads the first beat of
a burst. At most ``W_AHEAD`` bursts of 16 beats are owed, so a drain ends
within ``W_AHEAD * 16 + 2`` such cycles (66), and the whole soft reset, from
the request to the return of acceptance, within 73. With a slave that accepts
every address and every beat within ``S`` cycles of its offer, each of these
costs at most ``S + 1`` cycles, so the soft reset ends within ``73 + 66 S``
cycles. The second task of the proof assumes such a slave with ``S`` = 2 and
proves the bound of 205 cycles. Other values of ``S`` follow by the same
count but were not run. The proof joins the job manager with the DMA of the
ring proof, under the same slave and software environment module. Write
responses are not waited for, because the response tracker keeps its count
across the datapath reset.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_drain_bound``          a drain ends within 66 cycles in which the slave
                           stalls neither channel
``a_soft_fixed``           a soft reset takes ``DP_RST_CYCLES + 2`` cycles
                           besides its drain
``f_soft_bound``           a soft reset returns acceptance within 73 cycles
                           in which the slave stalls neither channel
``f_soft_fair``            with a slave that waits at most 2 cycles a
                           transfer, a soft reset ends within 205 cycles
``a_hold_length``,         the datapath reset lasts ``DP_RST_CYCLES`` cycles
``a_hold_whole``
``a_hold_after_drain``     the datapath reset starts only after the drain
``a_lost_upto_seq``        the lost range ends at the next number to accept
=========================  =================================================

The wrapper bounds the work left in a drain by one cycle a beat (every owed
burst counted at 16 beats), 17 for a pending address and one for an idle
load, and shows that the count of unstalled drain cycles plus this work never
exceeds 66. For the bound in all cycles, the work is weighted by ``S + 1``
less the cycles already waited on each channel, and the drain cycles plus this
weighted work never exceed 198.

Aperture combiner (``apz_combine``)
***********************************

The combiner pairs the beats of its apertures by delayed beat number. Its
decision stage acts on a beat two cycles after the port, against a combined
number that may move while the beat waits, so a fault shows as a beat that is
lost, paired with the wrong number or reported late without cause, and only
for some timings of beat numbers, gaps and restarts. The proof runs the
combiner at two apertures with a skew buffer of 8 entries and a force distance
of 4 (the parameters ``SKEW_BEATS`` and ``FORCE_BEATS``, 64 and 32 in the
product, the buffer twice the force distance in both), with full 16-bit beat
numbers, 9-bit delays and 64-bit beats. Every input is free: valid, counts,
erasure masks and beat numbers with any jumps, restarts in any cycle with any
enable mask and delays, and resets in mid-traffic. The only assumption is a
reset in the first four cycles, which fills the configuration and stage
registers that have no reset.

The wrapper holds the combining rules of the interface specification as a
model that takes one step a cycle. It keeps the next combined number, the last
number of every aperture, the held beats with their numbers, counts and masks,
the previous beat for the lane delay and the absent runs. Its force test takes
the last number less the aperture's whole-beat delay, which the wrapper
carries beside each beat. It takes the input beats two cycles late, where the
combiner's decision stage acts on them, and its results go through two more
registers to the ports. The port assertions require every output in every
cycle to be the model's. Because the numbers, the data and the restarts are
free, a beat that is lost, duplicated, reordered, wrongly discarded or paired
with another number fails one of them. Like the combiner, the model discards a
beat whose number is already held.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``f_valid``, ``f_num``     combined beats leave in the cycles and with the
                           numbers that the rules give
``f_data``                 each aperture's lanes are those of its beat with
                           the combined number and of the beat before it,
                           moved by the lane delay, or count 0 and erased
                           where that beat is missing
``f_absent``               an enabled aperture is absent exactly when its
                           beat was not stored
``f_late``                 every discarded beat is reported once,
                           ``COMBINE_LAT`` cycles after it was presented
``f_absent_now``,          the absent status and the run event follow the
``f_absent_run``           combined beats
``f_ready``                the inputs are ready in every cycle out of reset
``a_store_free``           a beat in the window meets a held entry only
                           when the entry holds its own number, so no held
                           beat is written over
``a_budget``               a beat that follows its aperture's last number by
                           one, with the undelayed lead under the force
                           distance and the aperture at most one number
                           behind ``T``, lands in the window when the delay
                           is under the force distance in whole beats
``a_pace``                 such a beat leaves the undelayed lead under the
                           force distance
``a_read_number``,         the beat that leaves for an aperture carries the
``a_bypass_number``        combined number
``a_held_present``         a held beat and an arriving beat never both give
                           the combined number
``a_window``               every held entry lies within the buffer depth of
                           the next combined number, at its number's index
``a_lead``,                each aperture's lead registers are its last
``a_undelayed_lead``       delayed and undelayed numbers less the next
                           combined number
``a_out_consecutive``      combined beat numbers rise by one between
                           restarts
``a_next_step``            the next combined number moves only with a
                           leaving beat, and then by one
``a_define_once``,         the timebase is defined once after a restart, and
``a_seen``,                the compare and decision stages agree on it
``a_leave_defined``
``a_tready_reset``,        the inputs are ready exactly out of reset
``a_tready``
``a_absent_event``,        absent flags come only with a combined beat, and a
``a_disabled_idle``        disabled aperture holds nothing
=========================  =================================================

``a_budget`` and ``a_pace`` check the budget of the buffer. An aperture that
keeps pace keeps its undelayed lead under the force distance, so its delayed
numbers run at most the force distance plus its whole-beat delay past ``T``.
That is inside the window for a delay under the force distance, which is 31
beats with 32 of lead in the 64 entries of the product. An aperture that lags
the leading one by up to the force distance in undelayed number is not behind
``T``, because a forced beat leaves only while some undelayed lead is at least
the force distance. That step spans the apertures and is a property of the
rules, to which the port assertions hold the combiner. A cover run of 16
cycles in a copy of the tree reached a beat stored in the last entry of the
window at a delay of 3 whole beats, the largest under the force distance of
the proof, in step 8.

The ``a_`` assertions are concurrent assertions at the end of
``apz_combine`` and ``apz_combine_lane`` and run in every simulation of the
unit. The port assertions have no checker of their own, because the model
they compare with is the wrapper's. In simulation the same comparison is
made against the C model of the combiner by its unit test.

The induction closes at depth 3 with the proof aids below. The proof was
checked against two faults in copies of the tree, run as a bounded check of 12
cycles with the proof aids and the unit assertions removed, so that only the
port assertions remain. A compare stage that registers the distance from ``T``
in place of the distance from ``T + 1`` fails ``f_data``, ``f_absent`` and
``f_absent_now`` at step 9, and an output stage that takes the bypass register
and the buffer the wrong way round fails ``f_data`` at step 8. Two faults of
the force test were run the same way. A lane that forces on its delayed lead
in place of the undelayed one fails ``f_valid``, ``f_absent`` and
``f_absent_now`` at step 8, and an undelayed lead register that is not stepped
with ``T`` fails the same assertions at step 9.

Properties in simulation
************************

The properties below are stated in a proof wrapper and run in Verilator as
concurrent assertions of a checker module, which the named testbench binds to
the units. A checker keeps its own counts from the ports and from the
handshakes between units, and takes no value from the proof wrapper. Where the
proof assumes something of a neighbour, the checker tracks that condition
itself and its assertion is active only while the condition held.

.. list-table::
   :header-rows: 1

   * - proof property
     - simulation assertion
     - checker, bound to
     - test
   * - ``f_a_head``, ``f_b_head``, ``f_order``, ``f_order_done``
     - ``a_order_head``
     - ``apz_fifo_check``, ``apz_fifo``
     - ``make test-prim``
   * - ``f_a_once``, ``f_b_once``
     - ``a_order_count``
     - ``apz_fifo_check``, ``apz_fifo``
     - ``make test-prim``
   * - ``f_oldest_step``, ``f_oldest_hold``
     - ``a_record_step``
     - ``apz_record_check``, ``apz_scppm``
     - every top-level test
   * - ``f_record_accepted``
     - ``a_record_accepted``
     - ``apz_record_check``, ``apz_scppm``
     - every top-level test
   * - ``l_record_age``
     - ``a_record_age``
     - ``apz_live_check``, ``apz_scppm``
     - every top-level test
   * - ``l_gap_phi``
     - ``a_record_gap``
     - ``apz_live_check``, ``apz_scppm``
     - every top-level test
   * - ``f_soft_bound``
     - ``a_soft_bound``
     - ``apz_soft_check``, ``apz_scppm``
     - every top-level test
   * - ``f_soft_fair``
     - ``a_soft_fair``
     - ``apz_soft_check``, ``apz_scppm``
     - ``make test-top-soft-reset``, ``make test-top-resets``

The FIFO scoreboard keeps every pushed entry in push order. At every cycle a
valid head must be the oldest entry not yet popped, with the data it was
pushed with (``a_order_head``), and the count must equal the entries held
(``a_order_count``). The primitive testbench also compares the FIFO with a
queue in its own test sequence.

The record checker counts the accepted codewords itself and takes a move of
the ring write index as a record. The oldest unreported number must move by
one with every record and stay otherwise (``a_record_step``), and a record
must report a number below the count of accepted codewords
(``a_record_accepted``). The step check is off in a cycle after the ring
was set to fewer than two entries, because a record does not move the index
of a one-entry ring. The sequence numbers written in the records are checked
against the accepted codewords by the top-level tests.

The record age checker keeps the acceptance cycle of every unreported
codeword. It bounds the age of the oldest by ``B`` (``a_record_age``) and the
cycles since the last record, while a codeword is unreported, by ``G``
(``a_record_gap``). Both are computed by the rules of the record response
proof at full size (``apz_live_bound_pkg``), with a frame of 79 beats, four
contexts and three channel buffers. The checker takes every other bound from
the run: the largest iteration limit of an accepted descriptor, and the
longest wait seen so far for a SISO pass, for the decision buffer unit after
an outer pass, for a front-end offer, for a ring read and for the slave on
each channel. The check therefore covers the record path and not the decode
time, which the SISO tests and the throughput target cover. It applies from
a cycle with no unreported codeword on, and is off from a disabled ring, a
soft reset or a halt of the DMA until the next such cycle. At the end of a
run the checker prints how many records it checked, the longest age and gap
and their bounds, and how many codewords it checked that still had no record
in the last cycle. ``test-top-smoke`` stops as soon as the testbench sees its
third record, before the oldest unreported number moves, so the checker
shows two records and one such codeword.

The five top-level tests below were run with the checker and passed. The
bounds differ between tests because each takes its neighbour bounds from its
own run, and ``make test-top-axi-stall`` holds the slave for thousands of
cycles on purpose.

========================  =======  ==================  ==================
test                      records  longest age, bound  longest gap, bound
========================  =======  ==================  ==================
``test-top-smoke``        2        5,881, 356,952      3,778, 44,619
``test-top-ring-full``    8        22,044, 213,864     6,118, 26,733
``test-top-axi-stall``    20       71,198, 33,404,512  50,116, 4,175,564
``test-top-throughput``   8        30,284, 298,640     17,071, 37,330
``test-top-resets``       17       7,031, 319,232      6,934, 39,904
========================  =======  ==================  ==================

In a copy of the tree whose DMA never takes the completion of sequence
number 1, ``test-top-throughput`` stopped on ``a_record_gap`` after 37,126
cycles without a record. ``test-top-smoke`` with the same fault ended on its
own record timeout first, because its software leaves ring entries unread.
The ring-read wait is counted from the write of an entry, as in the proof,
so the bound grows with that time and the check is weak in such tests.

The soft-reset checker counts the cycles of every soft reset, from the job
manager leaving its idle state to its return, and among them the cycles in
which the slave stalls neither the address nor the data channel.
``a_soft_bound`` bounds the second count by 73 in every soft reset.
``a_soft_fair`` bounds the whole soft reset by 205 cycles, but only while no
address or beat has waited more than 2 cycles in it, counting a wait that
began before the soft reset. Both bounds are computed from ``W_AHEAD`` and
``MAX_BURST`` of the DMA and ``DP_RST_CYCLES`` of the job manager, which the
bind reads from the units. At the end of a run the checker prints how many
soft resets it saw, how many met that condition and the longest of each. The
first three soft resets of ``make test-top-soft-reset`` hold the slave for
hundreds of cycles on purpose, so only ``a_soft_bound`` applies to them. The
fourth is requested while writes are in flight to a slave that answers every
address and beat within 2 cycles, as is the last soft reset of ``make
test-top-resets``, so that ``a_soft_fair`` is exercised.

Proof aids
**********

The remaining ``f_`` assertions of the wrappers strengthen the induction
step. They name relations between internal registers and the wrapper's own
bookkeeping that follow from the behaviour already checked, and a proof needs
them only because k-induction may start from any state that satisfies the
assertions. They are not run in simulation, because they state no behaviour
at the ports and the unit assertions and checkers above cover what they
support.

.. list-table::
   :header-rows: 1

   * - wrapper
     - proof aids
     - what they tie together
   * - FIFO
     - ``f_a_held``, ``f_b_held``
     - a tagged entry and its storage slot
   * - iteration controller, channel buffers
     - ``f_in_active``, ``f_out_active``, ``f_inner_live``, ``f_seq_known``,
       ``f_seq_next``, ``f_offer_next``, ``f_commit_seq``, ``f_row``,
       ``f_rel_range``, the cancel counters (``f_in_cancel``, ``f_in_count``,
       ``f_in_age`` and their ``f_out_`` pairs), ``f_pend_count`` and the
       unnamed context and queue checks
     - the pass flags, contexts, sequence registers, cancel counters and
       queue of accepted codewords of the controller and the buffer states
       of the channel store
   * - DMA ring, soft reset, status records
     - ``f_slave_owed``, ``f_owed_room``, ``f_wq_room``, ``f_due``,
       ``f_data_room``, ``f_wr_range``, ``f_pending``, ``f_pending_idle``,
       ``f_cmp_seq``, ``f_status_seq``, ``f_lost_live``
     - the response tracker, the write engine queues and the record in
       progress
   * - soft reset
     - ``f_soft_stop``, ``f_soft_drain``, ``f_soft_hold``, ``f_soft_lost``,
       ``f_soft_idle``, ``f_soft_state``, ``f_hold_run``, ``f_upto``,
       ``f_no_take``, ``f_beat_idle``, ``f_beat_range``, ``f_phi_max``,
       ``f_drain_phi``, ``f_drain_idle``, ``f_drain_work``, ``f_hold_work``,
       ``f_lost_work``, ``f_aw_wait``, ``f_w_wait``, ``f_drain_psi``,
       ``f_drain_total_idle``, ``f_stop_total``, ``f_drain_total``,
       ``f_hold_total``, ``f_lost_total``
     - the job manager's sequence and its assertion counters, and the work
       left in a drain against the cycles counted
   * - status records
     - ``f_front``, ``f_outstanding``, ``f_base``, ``f_offer``,
       ``f_hold_base``, ``f_base_upto``, ``f_base_lost``, ``f_base_dma``,
       ``f_lost_flags``, ``f_lost_range``, ``f_lost_pend``, ``f_live_pend``,
       ``f_no_lost``, ``f_offer_count``, ``f_pend_count``, ``f_rec_next``,
       ``f_acc_next``, ``f_dec_dma``, ``f_cmp_buf``, ``f_free_buf``,
       ``f_ctx_count``
     - the wrapper's in-order front end, the lost-to-reset range and the
       controller and DMA state that hold each unreported number
   * - aperture combiner
     - ``f_cfg``, ``f_restart``, ``f_next``, ``f_define``, ``f_out_leave``,
       ``f_model``, ``f_check``, ``f_reset``, ``f_out_next``, ``f_out_last``,
       ``f_restart_out``, ``f_stage1``, ``f_stage2``, ``f_stage3``,
       ``f_epoch``, ``f_prev_shift``, ``f_enabled``, ``f_last``, ``f_held``,
       ``f_diff``, ``f_after``, ``f_prev``, ``f_run``, ``f_current``,
       ``f_combined``, ``f_entry_num``, ``f_entry_data``
     - the stage registers, buffer entries, lead registers and output stage
       of the combiner against the delayed inputs and the model

The order and completeness that ``f_base_*`` and the lost-range invariants
support are checked in simulation by ``a_record_step`` and
``a_record_accepted``, by the unit assertions ``a_record_order``,
``a_lost_range``, ``a_lost_upto_seq`` and ``a_lost_first``, and by the
record checks of the top-level tests.

State encodings
***************

The wrappers compare internal state registers with the state types of the
units, which are declared in the packages: ``dma_state_e`` of ``apz_dma``
(``DMA_*``), ``ctx_state_e`` of ``apz_iterctl`` (``CTX_*``) and
``buf_state_e`` of ``apz_chstore`` (``BUF_*``) in ``apz_pkg``, and
``soft_state_e`` of ``apz_jobmgr`` (``SOFT_*``) in ``apz_regs_pkg``. Each
wrapper imports these packages and names the states by their enum items, so a
renumbered state is seen by the proofs directly and a renamed or removed state
fails elaboration.

Sizes are read through the hierarchy, where a local parameter of another
module can be reached directly. ``f_sizes`` asserts that
the wrapper's ``OWED_MAX``, ``W_AHEAD`` and ``MAX_BURST`` equal those of
``apz_dma`` and its ``N_CTX`` that of ``apz_iterctl``, and that the datapath
reset of ``apz_jobmgr`` lasts the 4 cycles that the job-manager invariants
count. These checks compare the wrappers with the design and have no
simulation form.

Results
*******

The results below were measured with ``make formal`` on a shared eight-core
machine while other builds ran. The time is the wall time of each proof,
including the Yosys front end.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - modules
     - assumptions
     - engine
     - depth
     - time
     - result
   * - ``fifo_depth3``, ``fifo_depth4``
     - order, no loss, no duplicate
     - ``apz_fifo``
     - none
     - k-induction
     - 8
     - 2 s and 1 s
     - pass
   * - ``iterctl``
     - decision buffer, slot and channel buffer ownership, record order,
       cancel bound
     - ``apz_iterctl``
     - SISO handshake, DMA holds what it reads and returns, channel store
       offers
     - k-induction
     - 6
     - 12 s
     - pass
   * - ``chbuf``
     - channel buffer ownership, offer order, record slots
     - ``apz_chstore``, ``apz_iterctl``
     - front-end rules, SISO handshake, DMA as above
     - k-induction
     - 6
     - 64 s
     - pass
   * - ``dma``
     - ring index, response counts, record order
     - ``apz_dma``
     - slave answers accepted bursts, software ring reads, completions in
       order
     - k-induction
     - 12
     - 10 s
     - pass
   * - ``records_order``
     - one record a codeword, in acceptance order, lost-to-reset range
     - ``apz_jobmgr``, ``apz_iterctl``, ``apz_dma``
     - in-order front end of four codewords, at most 16 unreported, SISO
       handshake, slave and ring reads as above
     - k-induction
     - 5
     - 29 s
     - pass
   * - ``records_live``
     - record within 10,827 cycles of acceptance, iteration limit 1 to 16
     - ``apz_jobmgr``, ``apz_iterctl``, ``apz_dma``
     - as ``records_order`` without soft resets, the neighbour bounds of
       Record response, and the assertions of ``records_order`` taken as
       proved
     - k-induction
     - 3
     - 245 s
     - pass
   * - ``drain_unstalled``
     - drain and soft-reset bounds in unstalled cycles
     - ``apz_jobmgr``, ``apz_dma``
     - slave and ring reads as above, completions in order
     - k-induction
     - 6
     - 4 s
     - pass
   * - ``drain_fair``
     - soft-reset bound of 205 cycles
     - ``apz_jobmgr``, ``apz_dma``
     - as ``drain_unstalled``, and the slave waits at most 2 cycles a
       transfer
     - k-induction
     - 6
     - 5 s
     - pass
   * - ``combine``
     - pairing by delayed beat number, no beat lost, duplicated or
       reordered, late and absent events
     - ``apz_combine`` at two apertures and 8 entries
     - reset in the first four cycles
     - k-induction
     - 3
     - 475 s
     - pass

The time of ``chbuf`` is from a run of that job alone (``make formal
FORMAL_JOBS=chbuf``) under a load average of about 3.5, after the channel
store gained the registered flags of the last reservation. The times of
``iterctl``, ``records_order`` and ``records_live`` are from a run of the
whole target after the channel store gained its records, which took about
305 s with a load average of about 7. In the run
that measured the other times, the whole target took 404 s with a load
average of about 17 on the eight cores, 335 s of it in the record response
proof, which was longer than all the other proofs together. No faster form
of it has been found. The ``yices`` engine, tried on an earlier form of the wrapper, had not finished
after ten minutes, and a depth of 2 also proves but takes as long. Counting
the iterations left for limits up to 16, where the earlier form allowed at
most 2, makes the proof 13% to 18% slower. The two forms took 488 s and
550 s, and 806 s and 950 s, when run side by side on the loaded machine.

The combiner proof was added later and run alone with ``make formal
FORMAL_JOBS=combine``, on the same machine under a load average of about 10.
The whole target, combiner included, passed in 848 s in the last run of
``.ci/run``, beside the test step. The induction step takes almost
all of its time. An earlier form of the wrapper with fewer aids proved at
depth 6 in about ten minutes, and the ``yices`` engine at depth 4 had not
finished after ten minutes.

The record response proof was checked against two changes in copies of the
tree. With ``G`` computed for 15 iterations while the limit may be 16 (30
cycles short), and with a DMA that never takes the completion of sequence
number 1, the induction step fails on ``l_gap_phi`` within a minute. The
first shows that the assumptions leave the induction step satisfiable and
that the bound needs every iteration the limit allows, the second that a
record path that stops fails the proof.
