Design review
#############

The architecture plan was reviewed independently before design work. They worked concrete cases through the plan and reported the
faults they could show. A second reading of the plan against the requirements
added the cases R1 to R6, and R7 to R28 were found later, by the tests, by a
code review and by reading the units against the specification. The cases A1
to A5 come from an independent review of aperture combining. Every fix below is part of the code and decoder specification
or the interface specification. The last column names the make targets or
runs that cover it and what they showed. Every test of ``make test`` named in
the rows R1 to R28 passes on the present RTL, and so do ``make elab``, ``make
formal``, ``make analysis`` and ``test-frontend-acq-every``. The rows A1 to A5
name the tests and runs that cover them. ``test-combine``, the combiner proof
of ``make formal``, ``test-frontend-aperture``, ``test-frontend-restart`` and
the top-level tests ``test-top-ap-*`` pass on the present RTL, and ``make
analysis`` gives the overflow table for one to four apertures. The error-rate
run with four apertures (``make fer-ap``) has had a pilot of 1,000 frames a
point only, below the 100 frame errors a point that a figure needs, so the
0.2 dB check of A3 and A4 is still open (README, Known issues). The figures of ``make synth``, ``make fer`` and
``make mix-seeds``, which run outside CI, are those of the README and the
documents it names.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 28 24

   * - #
     - failing case
     - severity
     - fix
     - covered by and result
   * - 1
     - The first codeword after reset is bound at its marker and its inner
       pass reads channel-store rows that the ingest writes thousands of
       cycles later. A slot freed while the next codeword is still filling
       does the same.
     - data corruption
     - A codeword becomes ready only when its last row is written, and only
       ready codewords are bound.
     - Assertion in the channel store that no row is read from a buffer that
       is not bound (``test-frontend-drop``, ``test-frontend-sync``);
       ``test-iterctl``; ``test-top-first-cw`` (ten codewords from the first
       cycle after reset, a buffer freed by an early CRC stop while the next
       codeword fills). The assertion never fires and every record matches
       the model.
   * - 2
     - Inner pass 2 at M = 16: segment 0's last window reads the beta at
       symbol 945, which segment 1 wrote earlier in the same pass, while the
       rule said previous pass.
     - model mismatch
     - Beta at a segment end comes from the current pass. Alpha at a segment
       start and beta at window ends inside a segment come from the previous
       pass, for both SISOs.
     - ``test-inner`` (M = 16, 32, 64, 128, passes 1, 3, 5) and
       ``test-outer`` (4, 8 and 16 engines, passes 2, 4, 6), bit-exact
       against the C model, with no mismatch; ``model-selftest`` recomputes
       every boundary and agrees
   * - 3
     - The encoder coded two bits a cycle, 7,560 cycles a codeword, longer
       than the frame at M = 16 and 32.
     - target miss
     - Four coded bits a cycle into four banks by inner position mod 4.
     - ``test-encoder`` (frame period exact at every M and rate, no gap) and
       ``test-top-encoder``: one frame every 3,812 cycles at M = 16 at both
       rates
   * - 4
     - Erased slots were zeroed and looked like observed empty slots, so the
       decoder favoured a background photon over an erased pulse.
     - coding loss
     - Erased slots get the erasure metric E, stored as one span per symbol,
       never as pairs.
     - ``test-frontend-pstat`` (spans), ``test-inner`` with erasure bursts
       (bit-exact), ``model-selftest`` (all-erased codeword runs to the limit
       and fails) and ``test-top-erasure`` (bursts and an all-erased codeword,
       every record as the model)
   * - 5
     - A write response never arrives and soft reset waits for it forever.
       Not waiting lets a late response count for the next frame.
     - hang
     - Outstanding responses are counted outside the soft-reset domain and
       stale ones are discarded. A missing response needs the hard reset.
     - ``test-dma`` (``soft_late``, ``timeout``), ``test-top-soft-reset``
       (responses held 2,500 cycles across four soft resets, every record
       issued after the responses of its own frame),
       ``test-top-bresp-timeout`` (halt on the withheld response, cleared by
       the hard reset only) and ``test-top-burst-limit`` (responses owed
       through five soft resets, up to the limit of 8)
   * - 6
     - Soft reset with bursts accepted on AW and partly sent, and AWVALID
       raised for another: the slave is left waiting for data, or AWVALID
       drops before its handshake.
     - protocol violation
     - A raised AWVALID is held until accepted and every owed W beat is sent
       with strobes cleared and WLAST in place.
     - ``test-dma`` (``soft``: 14 soft resets at random points under the
       slave-side protocol checker); ``test-top-soft-reset`` and
       ``test-top-resets`` under the same checker, with no violation
   * - 7
     - An error response or a soft reset with codewords accepted and not
       reported: they vanish without records and sequence numbers restart.
     - lost records
     - Sequence counters live outside the soft-reset domain and the DMA
       writes a lost-to-reset record for every unreported number.
     - ``test-dma`` (``soft``, ``axi_err``); ``test-regs`` (soft-reset
       sequence); ``test-top-axi-err`` and ``test-top-soft-reset``: sequence
       numbers contiguous, each in one record
   * - 8
     - The watchdog fires mid-pass at M = 128 and the channel buffer is
       refilled while the SISO still reads it.
     - data corruption
     - A stop cancels the pass and resources are freed only after the SISO
       acknowledges.
     - ``test-iterctl`` (abort, watchdog and double-bit stops mid-pass,
       release only after done); cancel cases of ``test-inner`` and
       ``test-outer``; ``test-top-cancel``, ``-cancel-128``,
       ``test-top-cancel-late``, ``-cancel-late-128``, ``test-top-ecc`` and
       ``-ecc-128``, in which the codeword behind every stop matches the
       model. The wait for the acknowledgement is not visible at the ports.
       ``test-iterctl`` and the ownership proof of the iteration controller
       (``make formal``) check it.
   * - 9
     - After a burst the stream slips by one beat. The flywheel tested only
       the old position and lock took about five codewords.
     - target miss
     - The correlator keeps running in FLYWHEEL and a hit elsewhere starts
       VERIFY there.
     - ``test-frontend-sync`` (slip of one beat after a burst, both ways);
       ``test-top-sync-burst``: lock 1.010 frame periods from the first whole
       marker after the burst and slip, 1.998 from the first clean beat
   * - 10
     - Clean input starting one beat into a marker locked after two frames
       and 31 beats.
     - target miss
     - The codeword after the first hit is taken provisionally and committed
       when VERIFY passes.
     - ``test-frontend-acq`` (sampled start offsets at every M) and
       ``test-frontend-acq-every`` (all 3,812 start offsets at M = 16, outside
       CI): at most two complete codewords of clean input before lock, and at
       worst 2.015 and 2.008 frame periods from the first clean beat.
       ``test-top-lock-time``, ``-m32``, ``-m64`` and ``-m128``: at worst
       1.015 frame periods from the first whole marker and 2.002 from the
       first clean beat, (README, Known issues)
   * - 11
     - The state-metric loop as four chained wide carry operations misses
       1.876 ns.
     - timing risk
     - Difference form with the loop inputs computed ahead of the loop and
       narrow loop adders.
     - ``make synth UNIT=apz_inner_rec FLIST=rtl/apz_inner_siso.f
       SDC=syn/internal.sdc`` (+638 ps) and ``make synth
       UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f`` (+596 ps) at
       the slow corner, before placement,
       and the whole block (``make synth``)
   * - 12
     - With NZ_MAX = 4 and a background of 0.01 at M = 64 nearly every
       codeword overflows and fails.
     - target condition
     - Overflow still fails the frame. The overflow probability against
       background is tabulated and the error-rate comparison runs below it.
     - ``make analysis``: with ``NZ_MAX`` 4 the overflow stays below 1e-3 a
       codeword up to a background of 3.9e-3 photons a slot at M = 16 and
       4.8e-4 at M = 128. ``make fer`` at a background of 1e-3: fixed point
       within 0.017 dB of floating point (Performance analysis)
   * - 13
     - The maxstar table was given by a formula that gives 1 at d = 21.
     - model mismatch
     - The table is its 21 entries, 0 from d = 21.
     - ``test-prim`` (RTL maxstar against the model over a range of inputs,
       no mismatch); ``model-selftest`` (the model's 21 entries and 0 from
       d = 21)
   * - 14
     - The extrinsic and encoder banks need a read and a masked write each
       cycle, which the one-port macros lack.
     - rejected as stated
     - The register-file macros are one-read one-write with a bit mask, and
       the RAM wrappers map to them.
     - RAM wrapper macro mapping (``make synth``): the whole block maps to
       207 macros (96 ``fakeram7_256x34``, 67 ``fakeregfile_128x64`` and 44
       ``fakeregfile_64x64``)
   * - R1
     - Alpha and beta clipped at 15/8 relative to state 0: in a long run of
       ones the outer metrics saturate together and the c1 extrinsics are 0.
     - coding loss
     - ``SM_W`` is 8 (five integer bits), and the recursion closes at that
       width.
     - ``test-smw-check`` (c1 extrinsics positive at 8 bits, 0 at 5 bits)
   * - R2
     - A 512-slot marker has only four pulses at M = 128, too few to acquire
       at one photon a pulse without false hits.
     - target miss
     - The marker is 32 PPM symbols at every M, with thresholds derived from
       the detection and false-hit probabilities.
     - ``make analysis``; ``test-frontend-acq`` at every M
   * - R3
     - A re-acquisition in FLYWHEEL while a codeword is filling strands it
       without its last row, and every later record waits behind it.
     - hang
     - The filling codeword ends at once as failed with its sync-lost flag,
       in its normal order, and the provisional codeword then starts.
     - ``test-frontend-sync`` (re-acquisition mid-codeword); ``test-iterctl``
       (sync-lost codewords)
   * - R4
     - A soft reset in mid-frame makes the encoder take the tail of the frame
       as a new frame with a valid CRC.
     - data corruption
     - An input-frame-open bit outside the soft reset makes the encoder
       discard beats through TLAST after the reset.
     - ``test-encoder`` (soft reset during a frame's input)
   * - R5
     - With the ring full, a codeword accepted after a soft reset is also
       written as lost to reset, and later gets a second record.
     - duplicate record
     - The next sequence number is captured when the soft reset begins, and
       lost records cover only numbers below it.
     - ``test-dma`` (``soft``: no number at or above the captured value
       marked lost); ``test-regs`` (capture in the soft-reset sequence)
   * - R6
     - Soft reset changes the strobes of a W beat already offered, and
       withdraws an offered slot-stream beat.
     - protocol violation
     - A beat already offered is held unchanged until accepted, on both the
       W channel and the slot stream.
     - ``test-dma`` (``soft``); ``test-encoder`` (soft reset with a beat
       waiting); top-level assertion on the slot stream
   * - R7
     - Four extrinsic entries share one register-file word. Both SISOs read
       one entry of a word while a masked write changes another entry of it
       in the same cycle, about 180,000 times over the interleaver sweep, and
       the macro leaves that read undefined.
     - data corruption (silicon only)
     - Every bank takes its writes through a five-entry buffer that sends to
       the macro only an entry outside the word being read, merges writes to
       a parked address and forwards parked data to a read. Simulation packs
       the words as the macros do and returns X on a collision.
     - ``test-ilv-check`` (the buffer on every bank at every M, rate and
       engine count, both sides); assertions ``a_word_collision`` and
       ``a_room``; ``test-ileave``, ``test-core``
   * - R8
     - The input slips by a few beats in LOCK without an erasure burst. A
       marker at another position was ignored in LOCK, so one misaligned
       codeword was accepted before FLYWHEEL re-acquired.
     - target miss
     - An early hit at ``ACQ_THR`` after a codeword ends enters VERIFY there
       and the old position is checked once more. A late marker is followed
       from FLYWHEEL.
     - ``test-frontend-slip`` (slips of 3 and 1 beats either way at M = 16
       and 128); ``test-top-slip-m16``, ``test-top-slip-m128-early`` and
       ``-late``
   * - R9
     - ``CTRL.LOOPBACK`` switched between jobs: sync kept the state of the
       other input, so software had to add a soft reset, which discards every
       codeword in flight. The loopback ready was also high for one cycle
       while the old input was still selected, which lost a beat.
     - hang of sync, lost beat
     - A change of the input select restarts sync in SEARCH with the first
       beat of the new input, and the loopback ready follows the registered
       select.
     - ``test-frontend-input``; ``test-top-loopback-switch``
   * - R10
     - Jobs of different M back to back: the interface did not say when
       sync moves to the new M or what happens to a codeword that is still
       filling at the old M, so the rule could not be verified.
     - unspecified
     - The last codeword fills at the old M, and the search at the new M
       starts with the beat after it (interface specification, Slot input).
     - ``test-frontend-order``; ``test-top-jobs``, ``test-top-jobs-64``,
       ``test-top-jobs-abort`` and ``test-top-jobs-flush``
   * - R11
     - Random mix on the slot input (seed 33): a job at M = 64 with five
       fixed iterations held two channel buffers and a provisional codeword
       the third when the next job's first codeword arrived, so that
       codeword was dropped at its marker as specified. The job stayed one
       short, took a codeword of the following frames in FLYWHEEL, and the
       last codeword of the stream waited in VERIFY for a marker that never
       came. Three of 15 frames had no record, and the interface did not say
       what commits the last codeword or how the input keeps pace.
     - unspecified
     - The interface specification states that a provisional codeword is
       committed by the next marker of the same M, that software sends it
       with the next frame, and how software paces the slot input by
       ``NEXT_SEQ`` less the records written. The mix test paces its input
       by that rule.
     - ``test-top-drop-order`` (the drop before an order change, the
       FLYWHEEL codeword against the model, the held provisional codeword
       and its commit); ``test-top-mix-slot-33``; ``make mix-seeds``
   * - R12
     - The inner SISO's extrinsic tree picked each lane's segment and word
       bit with functions of the run-time mode that divide by the mode's bit
       count, and synthesis built 16 dividers and 16 remainders on the mode,
       against the design rule of no divide on signals.
     - design rule
     - The lane positions of every mode are constants of the lane, fixed at
       elaboration and selected by a case on the mode, as in the extrinsic
       memory's lane map. The tree is split into lane groups and a join.
     - ``make elab`` fails on any ``$div``, ``$mod``, ``$divfloor`` or
       ``$modfloor`` cell left in the whole design after constant folding
       (it found 32 in the old tree); ``test-inner``, ``test-core``
       bit-exact
   * - R13
     - Jobs of M = 16 and then M = 128 queued back to back with one
       ``SYNC_CFG``: unless software rewrote the thresholds within one
       codeword of ``JOB_END``, the search at M = 128 used the M = 16
       thresholds (16 and 13 against 11 and 8), so markers were missed or
       found late.
     - lock delay, software timing
     - Every order has its own acquisition and lock threshold in
       ``SYNC_ACQ`` and ``SYNC_LOCK``, reset to the specification's values
       (the M = 32 acquisition threshold settled at 14, the lowest that
       meets the false-hit rule with the overlapping positions counted). The
       ingest checks each marker with the thresholds of the order it
       searches.
     - ``test-frontend-thr`` (each order locks with only its own thresholds
       in reach, M = 16 then M = 128 with the M = 16 thresholds out of
       reach); ``test-top-jobs`` and ``test-top-jobs-64`` with no register
       write between the jobs; ``test-regs``
   * - R14
     - An order change behind an accepted codeword with the input idle after
       its last beat: the sync restart kept the correlator restart armed
       for a beat that had not arrived. With a head job of a third order
       arriving with that beat, the kept arm would override the new clear
       and count the beat under the previous order.
     - wrong correlation (rare), assertion stop
     - Every sync restart drops the arm, because the restart clears the
       correlator itself.
     - ``test-top-jobs-gap`` (M = 16 then M = 128 with the input idle for 20
       cycles behind the old job's last beat); ``test-frontend-order-gap``
       (M = 16 then M = 128 with the input idle, then an M = 32 job at the
       head in the cycle after the first beat behind the gap, whose marker
       is not found, so sync locks at the M = 32 frames after it); the
       ingest's assertion that an arm belongs to an order change, in every
       simulation
   * - R15
     - A codeword of an aborted job still waits in the channel store when a
       second abort of another id, an abort of an id without codewords or
       the take of an older job's codeword comes first. The single armed id
       was replaced or disarmed, so the waiting codeword was decoded and
       reported without ``ABORTED``. A codeword that reused the id and was
       accepted after the abort was stopped.
     - wrong status
     - The controller keeps one entry for every accepted codeword it has not
       yet taken, pushed at the descriptor take, and an abort marks the
       entries of its id. Three entries suffice, because each of these
       codewords holds a channel buffer.
     - ``test-iterctl`` (two aborts in turn, an abort behind an older job's
       codeword, an abort of an unused id, an id reused after an abort, an
       acceptance in the abort cycle); ``f_abort_exact`` in the
       channel-buffer proof (``make formal``); ``test-top-abort-twice``,
       ``-abort-behind`` and ``-abort-other``, which failed before the fix
       and pass with it
   * - R16
     - An ``INJ_CMD`` arm written in the last cycle of the datapath reset of
       a soft reset reached the memories after the reset had ended, so it
       was not lost, and the next codewords took its flips.
     - wrong status
     - The register block drops an arm written while ``STATUS.SOFT_BUSY``
       reads 1, which covers the whole datapath reset.
     - ``test-top-collide-inj`` (failed before the fix, passes with it) and
       ``test-top-inj-arm``
   * - R17
     - A decoded codeword whose record the DMA had taken but not yet written,
       for example on a full ring, no longer set ``STATUS.BUSY``.
     - wrong status
     - ``STATUS.BUSY`` also reads 1 while the DMA holds a record, up to the
       write response of its status record.
     - ``test-top-collide-ring`` (failed before the fix, passes with it) and
       ``test-top-busy-fill``
   * - R18
     - An abort of its job, or a watchdog expiry, in the cycle in which the
       outer pass that ends a codeword's decode reported done, or while the
       CRC of that pass was checked, stopped the codeword. It was reported
       failed with ``ABORTED`` or ``WATCHDOG`` although its last pass had
       completed and passed its CRC.
     - wrong status
     - From the done of an outer pass until its check, an abort or expiry
       waits for the check. A pass that ends the decode keeps its result,
       and a codeword that would go on is stopped instead of starting its
       next pass. Assertions in the controller check that no flag is gained
       while a completed pass is checked and that a flagged codeword is
       stopped, so it is never reported good.
     - ``test-iterctl`` (an abort and an expiry from two cycles before the
       done to two after it, on a codeword that passes and on one that
       does not), which failed before the fix and passes with it
   * - R19
     - With the fix of R18, an expiry in the done cycle of an outer pass
       that did not end the decode was taken from the watchdog's level after
       the check. When ``WDOG_CYCLES`` was raised again during the check, the
       expiry was lost, and the codeword went on and was reported good after
       a second pass.
     - wrong status
     - An expiry from the done of an outer pass until its check is held for
       the check like an abort. A pass that does not end the decode then
       stops the codeword with ``WATCHDOG``.
     - ``test-top-wdog-end`` (failed before the fix, passes with it),
       ``test-top-abort-end``, ``test-top-wdog-write``, ``test-iterctl``
   * - R20
     - A soft reset requested while the status write of a record was in
       flight. A response taken two cycles before the datapath reset
       advanced ``RING_WR_IDX`` with no record event, one taken later,
       though still before the release, was dropped and its codeword
       reported lost, and a status write whose beats the drain had sent
       with cleared strobes could complete a record that was never
       written. A record committed in the last cycle before the reset
       returned its decision buffer in the first reset cycle.
     - wrong status
     - The status write in flight and its response are tracked outside the
       datapath reset, so every status response taken before the release
       completes its record with the event, an error response in that window
       counts, and a beat sent with cleared strobes cancels the record. A
       decision buffer is returned only for a record committed with the
       datapath out of reset, and never in a reset cycle. Assertions in the
       DMA check the event of every commit and that no return crosses a
       datapath reset.
     - ``test-dma-soft-status``, ``test-dma-soft-resp`` and
       ``test-dma-soft-resp-9`` (two of them failed before the fix, all
       pass with it), ``test-dma``, ``test-top-soft-reset``
   * - R21
     - A late slip while two codewords decode. The hit that enters VERIFY
       ends the codeword filling at the old position with its sync-lost
       flag, but its channel buffer came free only when the iteration
       controller took it off the ready queue, about 12 cycles after the
       hit or later behind unbound codewords. The provisional codeword,
       whose first beat is checked in the cycle after the hit, found no
       buffer and was dropped, and the codeword of the next frame was
       decoded in its place.
     - lost codeword
     - The channel store keeps codeword records apart from its buffers. A
       loss of sync frees the buffer in the cycle after the hit, straight
       from the ingest, and the record keeps its place in the acceptance
       order without a buffer. The iteration controller takes such a record
       without a decode and releases no buffer for it.
     - ``test-top-relock-busy-*`` (six runs, all failed before the fix),
       ``test-top-relock-ring-full-*`` (failed on a first fix that kept
       three records), ``test-frontend-slip``, ``make formal`` (channel
       buffer and record proofs)
   * - R22
     - Records run out while a buffer is free. A codeword ended by a loss of
       sync holds a record but no buffer until it is taken, so with the
       decoder held and two losses of sync in a row four records can be in
       use while a buffer is free, and the next codeword is dropped. No
       fixed number of records covers every sequence of losses and
       restarts while the decoder is held.
     - lost codeword, specification gap
     - Four waiting codewords for three buffers. The interface
       specification (Slot input) drops a codeword also while four
       codewords, accepted or provisional, wait to be taken, and says that a backed-up decoder still takes a codeword
       that needs no decode.
     - ``test-top-record-limit-lost`` (four lost codewords wait with
       every buffer free), ``test-top-relock-two-slips``,
       ``test-top-record-limit`` (four codewords wait with a buffer
       free)
   * - R23
     - The revert of a false early hit while two codewords decode. The
       discarded provisional codeword's buffer came free about nine
       cycles after the revert, and the codeword at the old position,
       checked in the cycle after it, was dropped.
     - lost codeword
     - A discard goes straight from the ingest to the channel store, like a
       loss of sync, and frees the buffer for the next first beat. The
       discarded codeword leaves the waiting codewords at once (R27).
     - ``test-top-revert-busy`` (frame 2's codeword stored and decoded),
       ``test-frontend-verify-move``, ``make formal`` (channel buffer proof)
   * - R24
     - A second slip while sync verifies. After a late slip that FLYWHEEL
       follows into VERIFY, or at acquisition, the next marker comes early
       or back at the old position. VERIFY acted only at its check beat,
       missed there and returned to SEARCH, so lock came at the third marker
       after the slip, 2.010 frame periods from its first whole marker at
       M = 16, and the codeword after that marker was not decoded.
     - missed target, lost codeword
     - A hit at ``ACQ_THR`` away from the check beat moves VERIFY to it and
       discards the provisional codeword. The old check beat is still
       checked with ``LOCK_THR``, so a false hit on a true position costs
       the provisional codeword and no lock time (code and decoder
       specification, Sync states and Slips).
     - ``test-top-verify-slip-*`` (nine runs at every M), ``test-top-acquire-slip-*``
       (five), ``test-top-second-slip-back``, ``test-top-flywheel-verify``,
       ``test-frontend-verify-move`` and ``test-top-falsehit-*`` (false
       hits while verifying); the runs of the second slip failed before the
       fix
   * - R25
     - A miss in VERIFY while two codewords decode. The provisional codeword
       that the miss discards kept its buffer until the discard event had
       passed the compressor, about nine cycles, and the next marker's
       provisional codeword, one to eight beats later, was dropped.
     - lost codeword
     - As R23: the buffer of a discarded codeword is free for the next first
       beat.
     - ``test-top-verify-miss-*`` (every gap of one to eight beats, both
       rates), which failed before the fix
   * - R26
     - An early slip of a marker length or more in LOCK. The slipped marker
       completed its hit while a codeword filled and LOCK ignored it, so
       the expected marker missed, FLYWHEEL followed and the next marker
       entered VERIFY. Lock came 2.010 frame periods after the first beat
       of the slipped marker at M = 16 and 2.015 at M = 128, past the
       two-codeword target.
     - missed target
     - LOCK keeps such a hit while the codeword fills on. A hit at the
       expected position drops it, so a false hit costs nothing there. A
       miss enters VERIFY at the kept position with one loss counted, and
       lock comes one frame period after the kept hit (code and decoder
       specification, Slips).
     - ``test-top-early-slip-*`` (eleven runs at every M and ``LOSS_COUNT``
       1 to 4, slips of a marker length, one beat more and up to half a
       frame), ``test-top-early-ahead-m16-e200``,
       ``test-top-early-behind-m32-e1000``, ``test-frontend-early-slip``,
       which failed before the fix; ``test-top-early-false-*`` (copies in a
       locked codeword cost nothing)
   * - R27
     - A discard beside three waiting codewords. The discarded provisional
       codeword gave its buffer back at once but kept its record until the
       discard event had passed the compressor, about nine cycles later. With three
       records held by waiting codewords the next first beat found no free
       record and its codeword was dropped, although only three accepted
       codewords waited. This held for a move of VERIFY, a miss in VERIFY,
       a revert and a job end.
     - lost codeword
     - A discarded codeword leaves the count of waiting codewords in the
       cycle of the discard (interface specification, Slot input). Its
       record drains in a slot of its own. The channel store has seven
       record slots, at most four of them for waiting codewords, and the
       ingest makes at most three discards within the compressor's latency,
       so a slot is always free.
     - ``test-top-discard-*`` and ``test-frontend-discard-room``, which
       failed before the fix; ``make formal`` (channel buffer proof, with
       the pacing of discards as an assumption)
   * - R28
     - A false kept hit in LOCK followed by a missed marker, such as an
       erasure burst over it. Sync enters VERIFY at the false position
       instead of FLYWHEEL, so lock drops without the hysteresis of
       ``LOSS_COUNT`` and the codeword behind the missed marker is not
       taken.
     - lost codeword
     - None. It needs a false hit at ``ACQ_THR`` in the frame before the
       burst, fewer than one frame in a million at the reset thresholds,
       and lock is regained within the target. The cost is stated in the
       code and decoder specification (Slips).
     - ``test-top-early-behind-m32-e1000`` (VERIFY entered at a copy of the
       marker kept behind the true one, then moved by the next marker)
   * - A1
     - Beats were paired by arrival. At a restart with every delay 0, aperture
       1 runs 4 beats behind aperture 0, both first beats become one combined
       beat, and aperture 1's pulses land 4 symbols late for good, within the
       skew limit and unflagged. A slip on one aperture does the same, and the
       pairing depends on cycle timing that the C model cannot know.
     - coding loss, model mismatch
     - Every beat carries the beat number of the common timebase in TUSER,
       and beats are paired by their delayed number (number plus the whole
       beats of the aperture's delay).
     - ``test-combine`` (``skew``: arrival skew up to 32 beats and independent
       gaps at every restart, delays with lane shifts and one of 31 whole
       beats, with no late or absent beat; ``jump``: numbers that jump forward
       and back on one aperture and round the circle onto a number still
       held), against the combiner of the C model cycle by cycle; the combiner proof of ``make formal`` (no beat lost,
       duplicated or reordered, equal delayed numbers paired);
       ``test-top-ap-skew`` (four apertures of unequal signal and delays not
       all multiples of 16 slots, bit-exact in extrinsics and decisions) and
       ``test-top-ap-jump``
   * - A2
     - A restart waited for a cycle in which every enabled aperture presents a
       beat. With aperture 3 switched off, or two apertures valid on
       alternate cycles, that cycle never comes, and reception stops without
       a fault or an interrupt.
     - hang
     - The timebase starts at the first delayed number that any enabled
       aperture presents. An aperture that lacks beat ``T`` when another has
       presented the undelayed number ``T + AP_FORCE_BEATS`` is absent, its
       beat is erased and counted, and ``AP_ABSENT_RUN`` absent beats in a row
       raise the interrupt. The delay is not counted against that lead, so a
       delay of 31 whole beats and 32 beats of arrival skew fit the buffer
       together.
     - ``test-combine`` (``silent``: a restart with one enabled aperture
       silent, its return and the absent run; ``alternate``: apertures valid
       on alternate cycles; ``restart``: restarts under traffic);
       ``test-top-ap-silent`` (decoding goes on, the counters, ``AP_STATUS``,
       ``IRQ_STATUS.AP_ABSENT`` and the records' ``ABSENT`` field as the model
       gives); ``test-top-ap-restart`` (``AP_CTRL`` writes and soft resets in
       mid-traffic and in the first cycle after a reset, lock within two
       codewords after each restart)
   * - A3
     - Every aperture's background makes combined slots nonzero. At M = 16
       and 3.9e-3 photons a slot per aperture, the one-aperture limit, four
       apertures overflow about 22% of codewords at ``NZ_MAX`` = 4.
     - target condition
     - ``NZ_MAX`` stays 4 by default, as the requirements fix it. The
       performance analysis and the README give the background per aperture
       up to which overflow stays below 1e-3 a codeword for one to four
       apertures, and the error-rate run uses a background below the
       four-aperture limit.
     - ``make analysis`` (overflow table for one to four apertures at every
       M); ``make fer-ap`` with four apertures (pilot only)
   * - A4
     - Partial erasures contributed nothing. Aperture 0 (Ks 3, Kb 0.01)
       counts 1 in slot 5 and is dead in slots 6 to 15 while aperture 1 sees
       nothing, so slots 6 to 15 got 0 where the likelihood gives them Ks,
       and the pulse probability there fell from 0.40 to 0.03. Dead time
       starts a burst after every detection, so this is common.
     - coding loss
     - One erasure span per aperture with its own ``E_a``, added by the inner
       SISO for each span that holds a slot. Exact for one run of erased
       slots per aperture in a symbol, with a rule of stated cost for two.
     - ``test-frontend-aperture`` (pair metrics and the spans of four
       apertures); ``test-top-ap-deadtime`` (dead-time erasures of 3 to 20 slots
       after detections, bit-exact against the model, which does not count
       the symbols with two runs in one aperture), ``test-top-ap-burst`` (a
       burst on one aperture and on all); ``test-inner`` (two to four spans
       on one slot);
       ``make fer-ap`` with four apertures and dead-time erasures, within
       0.2 dB of exact floating-point combining (pilot only)
   * - A5
     - Weights were registers applied at whatever beat a write landed on,
       while the scale and erasure metric bind per codeword. After a job
       change one or two codewords were combined with the old weights and
       scaled with the new scale, and the erasure metric stayed summed over
       an aperture that had dropped out. The model cannot place such a write.
     - coding loss, model mismatch
     - Combining moves into the compressor, after sync. Every job gives each
       aperture its own ``SCALE_a`` and ``E_a``, which a codeword takes with
       its job. An absent aperture is erased, so the erasure metrics need no
       set of active apertures.
     - ``test-top-ap-jobs`` (jobs with different ``SCALE_a`` and ``E_a`` back
       to back, an aperture stopped in mid-codeword, bit-exact against the
       model); ``test-frontend-aperture`` and ``test-top-flush-provisional``
       (a new job between a codeword's first beat and its commit, whose
       scales the codeword must take)
