Alpheratz-SCPPM top-level test plan
###################################

The top-level testbench instantiates ``apz_scppm`` by its ports with the
reusable testbench components: a slot-stream source, a user-frame source, a
stream sink for the encoded output, an AXI4 write slave with a sparse memory,
stalls, response delays, error injection and a slave-side protocol checker, an
APB4 driver and a cycle watchdog. Every encoded beat is compared with the
model's encoder, and the encoded output must stay idle while no user frame has
been sent or loopback is on. Frame and marker lengths, frame bytes, the write
bursts of a record and the sync thresholds follow the job's M and rate, taken
from the model and the specification. Expected values come
from the C reference model over DPI. Every test is a make target that prints
the closing line "N passed, N failed" and exits non-zero on a failure, with
fixed seeds and assertions on.

In every top-level test the testbench also counts the bursts outstanding on
the AXI port, from the address handshake to the response, and fails when more
than 8 are outstanding. It prints the largest count at the end of the run. It
drives ``i_apb_pprot`` and ``i_m_bid`` with new random values in every cycle,
which the block must ignore.

The top-level tests share one testbench binary and choose their test with
``+test=NAME``. The testbench identifies records at the AXI port: a status
write counts when its response returns OKAY, unless a later status write goes
into the same ring entry, which happens when a soft reset discards the
response. Each entry is checked for bytes written outside its frame and status
record and then forgotten, so the next record in it shows only its own bytes.

The status column reads "passes" for a test in the CI test list that passes,
"known issue" for a test in the list that fails and is listed as a known
issue, "partly" where another test makes some of the checks, and "planned"
for a test not yet written.

Tests
*****

.. list-table::
   :header-rows: 1
   :widths: 20 50 18 12

   * - test
     - checks
     - covers
     - status
   * - ``test-top-smoke``
     - Registers after the hard reset (ID, an unmapped read with PSLVERR, slot input ready), one job of three clean M = 16 codewords from the model's encoder, and their records in the ring against the model (status record and frame bytes).
     - Build order: encoder-to-decoder path at M = 16
     - passes
   * - ``test-top-decode``
     - Six M = 16, rate 1/2 codewords from the model's encoder through the Poisson channel (Ks = 1.2, Kb = 0.01, and one codeword at Ks = 0.9 that fails) with random valid gaps, the nominal SCALE and ERASE, early stopping and a limit of 8, under random AXI back-pressure and response delays and a ring of four entries. Every record is compared byte for byte with the model (ITERS, CRC_OK, GOOD, OVF_COUNT and the decisions), good frames carry the encoded data, the records appear once each and in order, and no record is good without a passing CRC.
     - Bit-exact decisions at M = 16; every accepted codeword yields one record
     - passes
   * - ``test-top-errors``
     - One job at M = 16 with a limit of 6: a clean codeword that passes at iteration 1, a codeword that needs the whole limit with a double flip armed into the extrinsic memory 1,500 cycles after its last beat (ECC_DED, failed, the decisions of its last completed pass), a clean codeword right after it (good), a symbol with NZ_MAX + 1 firing slots (OVERFLOW, failed), a marker erased by a burst that runs on into the codeword (lock held, decoded as the model) and an all-erased codeword (runs to the limit and fails). The records are compared with the model.
     - Corner cases: CRC pass at iteration 1, double-bit error mid-iteration, symbol over NZ_MAX, marker hit by an erasure burst; all-erased codeword
     - passes
   * - ``test-top-errors-128``
     - One job at M = 128, rate 2/3 with a limit of 6: a clean codeword that passes at iteration 1, a weak codeword (Ks = 0.9, Kb = 0.01) with a double flip armed into the extrinsic memory 6,000 cycles after its last beat (ECC_DED, failed, ITERS below the model's and the decisions of its last completed pass), the next codeword arriving directly behind it (good, as the model), and a clean codeword with one symbol of NZ_MAX + 1 firing slots (OVERFLOW and CRC_OK, failed, OVF_COUNT from the model). CNT_OVF_CW counts every codeword with an overflowed symbol, the weak one included.
     - Corner cases at M = 128: CRC pass at iteration 1, double-bit error mid-iteration, symbol over NZ_MAX
     - passes
   * - ``test-top-errors-128-sync``
     - At M = 128, rate 2/3 in LOCK, a marker erased by a burst that runs into its codeword: STATUS.SYNC reads FLYWHEEL after the missed marker and LOCK after the next one, no loss of lock is counted, and the codeword is decoded as the model. An all-erased codeword then runs to the limit of 5 and fails. The job's SCALE is 24, because the model fails a noiseless M = 128, rate 2/3 codeword of pulse count 2 at SCALE 16 and 20. Every record is compared with the model.
     - Corner cases at M = 128: marker hit by an erasure burst, all-erased codeword
     - passes
   * - ``test-top-errors-128-stall``
     - Clean M = 128, rate 2/3 codewords with the write data channel held from the first record until CNT_DROP_CW reads nonzero, then one more codeword after the release. Records and dropped codewords add up to the codewords sent, CNT_DROP_BEAT is 17,280 beats per dropped codeword, the records are contiguous, in frame order and as the model, and the codeword after the release is the last record.
     - Corner case at M = 128: stalled AXI write channel
     - passes
   * - ``test-top-jobs``, ``test-top-jobs-64``
     - Two jobs queued back to back, M = 16 rate 1/2 (limit 16) then M = 128 rate 2/3 (limit 4), and M = 64 rate 1/2 (limit 10) then M = 32 rate 2/3 (limit 4), each with its own LLR scale and erasure metric and a count of two. The old job's second codeword is weak, so it runs to its limit, and the first codeword of the new M follows its last beat directly. The old job ends by count while that codeword fills, and both jobs run on the reset thresholds of their orders with no register write between them. Both codewords of each job are accepted and decoded under their own job's settings, the new job's first record follows the old job's last within one inner pass (so the two decoded side by side), CNT_LOCK is 2 and CNT_LOCK_LOSS is 0.
     - M or rate change between jobs; every accepted codeword yields one record
     - passes
   * - ``test-top-jobs-abort``
     - As ``test-top-jobs`` at M = 16 then M = 128, with ``JOB_CMD.ABORT`` of the old job's id once both codewords of the new job are taken and the old job's last codeword still decodes. That codeword is reported failed with ABORTED and the decisions of its last completed pass, the new job's codewords match the model and the new job stays at the head.
     - Abort of a job that is no longer at the head
     - passes
   * - ``test-top-abort-decoded``
     - At M = 16, a job of clean codewords with a weak one third (model: the limit of 16, CRC failing) and a second job queued behind it. The DMA is held from the start, on its write responses (``+hold=bresp``) or by a ring of two entries that software leaves full (``+hold=ring``). ``JOB_CMD.ABORT`` of the first job's id is written 3,000 cycles after the weak codeword's last beat, while it decodes and the next codeword fills, and the DMA is released 2,000 cycles later. The two codewords whose decode ended before the abort, the second one's record still waiting for the DMA, carry the model's ITERS, CRC_OK and decisions, GOOD and no ABORTED. The weak codeword is reported ABORTED and not good with the decisions of its last completed pass, the filling one ABORTED without data, and the second job's codewords match the model. No codeword is dropped, and the counters and ``JOB_STATUS`` follow. The held responses run on seed 31 and the full ring on seed 32.
     - Abort while a decoded record waits for the DMA
     - passes
   * - ``test-top-abort-twice``
     - At M = 16, a first job of three codewords whose first is weak (model: the limit of 16, CRC failing), so that the two clean ones behind it finish and wait for it, then a job of two clean codewords that is aborted 300 cycles after the last beat of its second codeword, while both wait in the channel store without a decode. The next job becomes the head, takes one codeword and is aborted 300 cycles after its last beat, before the first aborted job's last codeword has started a decode. Every codeword of both aborted ids is reported ABORTED without a decode (ITERS 0, no data), and the first job's codewords and two codewords of a last job, sent once the first job is reported, match the model. Where a codeword was at each abort is taken from its commit, the slot beats taken, its first inner pass start and its last outer pass end, and a codeword that starts or ends within 16 cycles of an abort may carry either outcome. Each record is printed with its job id, its place at each abort and its flags. ``NEXT_SEQ`` at each abort, ``JOB_STATUS`` after each abort and at the end, CNT_GOOD, CNT_FAILED, CNT_RECORDS and CNT_DROP_CW are checked.
     - Two aborts in turn with codewords of the first aborted job waiting in the channel store
     - passes
   * - ``test-top-abort-behind``
     - As ``test-top-abort-twice`` with a first job of four codewords, so that its clean last codeword waits in the channel store, and one codeword of the aborted job behind it. The abort, written 300 cycles after that codeword's last beat, is the only one. The first job's last codeword matches the model and the aborted job's codeword is reported ABORTED without a decode.
     - Abort of the head job with a codeword of the previous job waiting ahead of its own
     - passes
   * - ``test-top-abort-other``
     - As ``test-top-abort-twice``, with the abort written while the aborted job's second codeword is half received and an abort of id 0xEE, which no codeword carries, 300 cycles later. The second abort leaves ``JOB_STATUS`` unchanged. Both codewords of the aborted job are reported ABORTED without a decode, and two codewords of the next job, sent once the first job is reported, match the model.
     - Abort of an unused id after an abort
     - passes
   * - ``test-top-jobs-flush``
     - As ``test-top-jobs-64``, with the old job's count at 0 and ``JOB_CMD.FLUSH`` while its second codeword fills. The job ends by flush, the filling codeword is decoded normally and the new M is found directly behind it.
     - Flush in mid-job with a change of M
     - passes
   * - ``test-top-jobs-gap``
     - As ``test-top-jobs``, with the slot input idle for 20 cycles after the old job's last beat, so that this beat has passed sync before the next one is taken. The search at M = 128 starts with the first beat after the gap, the new job's first codeword is taken at the marker there and committed at the next one, and the records, CNT_LOCK and CNT_LOCK_LOSS are checked as in ``test-top-jobs``.
     - Change of M with the slot input idle behind the old job's last codeword
     - passes
   * - ``test-top-resets``
     - Three soft resets at random points of continuous traffic with write responses held back, under the protocol checker, the last with a slave that answers every address and beat within 2 cycles. The next frame's first beat waits on the slot input through the datapath reset and is taken in its first cycle, APB reads run back to back across the reset, and LOST_UPTO is read as NEXT_SEQ. The records are contiguous in sequence number with each once, the lost-to-reset records come first and lie below LOST_UPTO, and the first frame after each reset is decoded. Then a hard reset in mid-traffic, an ID read whose access phase and a slot beat fall in the first cycle after it, the reset values, lock at the second marker and the records of the next frames.
     - Design review 6 and 7; resets
     - passes
   * - ``test-top-modes``
     - At M = 32, 64 and 128, each at both rates, and at M = 16 rate 2/3, with one job a rate. On the slot input with random valid gaps (``test-top-modes-slot-*``): a clean codeword that passes at iteration 1, one through the Poisson channel that passes after more iterations and one that fails at the limit of 6, with the nominal SCALE and ERASE and clean markers. Lock from clean input at the second marker (STATUS.SYNC, IRQ_STATUS.LOCK and o_irq). Through the encoder and the loopback (``test-top-modes-loopback-*``): clean frames with early stopping, which pass at iteration 1, and one with early stopping off, which runs to the limit of 3, at a SCALE of 6.0. Every status record byte for byte and the frame bytes bit for bit against the model, and the counters.
     - Bit-exact decisions at every M and rate; every accepted codeword yields one record; a rate change between jobs
     - passes (see Results)
   * - ``test-top-first-cw``
     - Ten M = 16 codewords back to back from the first cycle after the hard reset: noisy ones (Ks = 1.2, Kb = 0.01, four or five iterations) with two clean ones between them that stop at their first CRC, and a weak one at the end that runs to the limit of 8. The second clean codeword of a pair has no slow codeword ahead of it, and its record must come before the last beat of the noisy codeword behind it at least once in a run, so that its channel buffer is freed while that codeword fills. Every record, the first included, matches the model byte for byte, nothing is dropped, and the run is repeated after a hard reset in mid-traffic. That no row is read from a filling buffer is an assertion inside the design and is not checked here.
     - Design review 1
     - passes
   * - no test of its own
     - A clean, strong codeword that passes its CRC after the first outer pass with early stopping on: ITERS is 1 and the record is good. With early stopping off it runs to the limit.
     - Corner case: CRC pass at iteration 1
     - passes in ``test-top-modes`` at every M and rate and in ``test-top-errors``
   * - ``test-top-ecc``
     - One job with a limit of 4, at M = 16 (``test-top-ecc``) and M = 128 (``test-top-ecc-128``). A single flip and then a double flip are armed into the channel store while a noisy codeword fills, and a single and a double flip into the extrinsic memory in the second inner pass of an all-erased codeword that decodes alone, armed 0.55 frame periods after its last beat, with the next codeword arriving at once behind each. A single flip leaves the record as the model with ECC_SEC added (GOOD is unaffected), and CNT_CH_SEC counts at least once per inner pass. The double flip in the channel store stops the codeword in its first inner pass (ITERS 0, ECC_DED, no data). The double flip in the extrinsic memory stops the codeword with ITERS 1, because the entry written in the second inner pass is read before the second outer pass completes, with the decisions of the first outer pass when it has data. ``CNT_EXT_SEC`` and ``CNT_EXT_DED`` read 0 before their arms and are then read back to back until they read nonzero. Each must first read nonzero after its arm and before the first address of its codeword's record, and the single flip must be counted after the first iteration of its codeword and before the last, where an iteration is taken as a quarter of the cycles from the codeword's last beat to its record's first address. ``CNT_EXT_SEC`` must not change after that record. Every other record matches the model, IRQ_STATUS.ECC_SEC and ECC_DED are set, the SEC and DED counters of both memories are nonzero and nothing is dropped.
     - Corner case: double-bit error mid-iteration; design review 8
     - passes at M = 16 and 128
   * - ``test-top-overflow``, ``-m32``, ``-m128``, ``-nz2``, ``-nz8``
     - One job of four codewords at M = 16 (``-m32`` at M = 32, ``-m128`` at M = 128). A clean codeword with four single symbols over NZ_MAX (a tie with the pulse slot, larger counts than the pulse, every slot nonzero, and two bursts with observed slots between them) and two symbols at exactly NZ_MAX observed slots, one of them beside erased slots: OVF_COUNT 4, CRC_OK and OVERFLOW without GOOD. A codeword with every second symbol over NZ_MAX in six patterns (ties above and below the pulse slot, larger counts, every slot, ties at 15 and at 1), which the model decodes differently when ties go to the higher slot, so its decisions show the pairs kept. A codeword through the Poisson channel at a background of 0.2 photons a slot, with the signal raised until the model passes it: failed with CRC_OK, OVERFLOW and the model's OVF_COUNT. A clean codeword after them is good. Every record byte for byte and the decisions against the model, CNT_OVF_CW, CNT_GOOD, CNT_FAILED and no drop. ``-nz2`` and ``-nz8`` run the M = 16 case in the builds with NZ_MAX 2 and 8.
     - Corner case: symbol over NZ_MAX; design review 12
     - passes
   * - ``test-top-erasure``
     - At M = 16 under a job with the nominal SCALE and ERASE for Ks = 1.2, Kb = 0.01 and a limit of 8: a codeword through the model's channel with bursts of 24 slots in 2% of the beats, one with directed bursts (40 whole symbols, a burst across a symbol boundary, two bursts in one symbol, the first and the last symbol), both needing iterations and passing, an all-erased codeword whose erased slots keep their drawn counts (runs to the limit, failed without CRC_OK), and a clean codeword after it. A second job with ERASE 30 and a limit of 2 decodes the directed stream again, and the model's decisions there differ from those at ERASE 10 and 40, so the record shows the job's metric in use. Every record byte for byte (ERASE included) and the decisions against the model, CNT_GOOD, CNT_FAILED, CNT_OVF_CW and no drop.
     - Design review 4; all-erased codeword
     - passes
   * - ``test-top-sync-burst``
     - At M = 16 in LOCK, thirteen frames with erasure bursts from marker beat 4 to the 13th codeword beat. Two bursts keep FLYWHEEL and their codewords are accepted and good, the third drops lock to SEARCH with one loss and its codeword is not accepted, and clean input regains LOCK at the second marker. Then a burst followed at once by a slip of one beat late (a silent beat) and, later, one beat early (a beat dropped): FLYWHEEL, VERIFY at the new position with one loss, LOCK at the next marker, no SYNC_LOST record, the codeword across the slip decoded as the model fed the beats taken, and the first codeword after the slip good. STATUS.SYNC, CNT_LOCK, CNT_LOCK_LOSS and IRQ_STATUS after every marker, the whole STATUS.SYNC trace, lock no later than the last beat of the second complete frame after the burst or the slip (performance analysis, Lock time), records contiguous and against the model, no drop.
     - Corner case: marker hit by an erasure burst; design review 9; lock-regain target
     - passes, lock 1.010 frame periods from the first whole marker after the burst or slip, 1.998 from its end
   * - ``test-top-lock-time``
     - Clean input started at offsets spread over one frame period at each M. The lock interrupt rises no later than the last beat of the second complete frame of clean input, counted from the first beat of its first whole marker (performance analysis, Lock time), and the provisional codeword is committed. The lock time from the first clean beat is reported as well.
     - Design review 10; lock-regain target
     - passes at M = 16, offsets 0, 1, 31 and 1,906 beats, at worst 1.010 frame periods from the first whole marker and 2.002 from the first clean beat; from offset 0 at every M in test-top-modes
   * - ``test-top-lock-time-m32``, ``-m64``, ``-m128``
     - As ``test-top-lock-time`` at M = 32 (offsets 0, 1, 63 and 3,057 beats), 64 (0, 1, 127 and 5,105) and 128 (1, 255 and 8,769). Lock is dropped in half a frame period of silence with LOSS_COUNT at 1, which keeps the runs short, and restored to 3 before the clean input. The first complete codeword is decoded and good, and CNT_LOCK and CNT_LOCK_LOSS count every lock and loss.
     - Design review 10; lock-regain target
     - passes, at worst 1.011, 1.013 and 1.015 frame periods from the first whole marker, 2.001, 2.001 and 2.000 from the first clean beat
   * - ``test-top-slip-m16``
     - In LOCK on clean M = 16 input, the slot timing slips inside a codeword by -3, -1, +1 and +3 beats (beats dropped, or silent beats inserted), with no erasure. The codeword across the slip is compared with the model fed the beats that the ingest takes, a late slip of more than one beat leaves a SYNC_LOST record without data for the codeword started in FLYWHEEL, and the next frame is decoded and good. Every good record carries a frame that was sent and CRC_OK, the records are contiguous and in order, STATUS.SYNC goes from LOCK through VERIFY (after FLYWHEEL for a late slip) back to LOCK and never to SEARCH, and CNT_LOCK, CNT_LOCK_LOSS and IRQ_STATUS count one lock and one loss. Lock must come no later than the last beat of the second complete frame after the slip.
     - Slips; design review 9; lock-regain target
     - passes, lock at most 1.010 frame periods from the first whole marker after the slip, 1.948 from the slip
   * - ``test-top-slip-m128-early``, ``-late``
     - As ``test-top-slip-m16`` at M = 128, with slips of -3 and -1 beats in one run and +1 and +3 beats in the other.
     - Slips; design review 9; lock-regain target
     - passes, lock at most 1.015 frame periods from the first whole marker after the slip, 1.943 from the slip
   * - ``test-top-relock-busy-k2``, ``-k16``, ``-k30``, ``test-top-relock-busy-23-k2``, ``-23-k16``, ``-23-k30``
     - One job of clean M = 16 codewords at rate 1/2 (2/3 in the ``-23`` runs) with a limit of 16, early stopping off and a count of 0, the sync registers at their reset values, on aperture 0 alone with a beat in every cycle. Frames 0 and 1 come back to back, then 2, 16 or 30 silent beats (a late slip of k beats) and frames 2, 3 and 4 back to back. The input is checked first: the expected marker of frame 2 stays below ``LOCK_THR``, and only the five markers reach ``ACQ_THR``. Sixteen inner passes of codeword 0 outlast the input, so codewords 0 and 1 hold two channel buffers throughout it, and no record may appear before its last beat. The codeword that FLYWHEEL starts at the old position is ended by the hit at frame 2's marker and its buffer is freed, so frame 2's provisional codeword is stored. Read between beats 2 and 31 of frame 3's marker, ``NEXT_SEQ`` is 3, sync is in VERIFY, ``CNT_DROP_CW``, ``CNT_DROP_BEAT`` and ``IRQ_STATUS.DROP`` are 0 and one loss of lock is counted. From beat 12 of frame 4's marker sync is in LOCK, ``NEXT_SEQ`` is 4, and frame 3's codeword has found every buffer held (``CNT_DROP_CW`` 1, ``CNT_DROP_BEAT`` 3,780, ``IRQ_STATUS.DROP``). Frame 4's codeword is dropped as well (2 and 7,560 after the input). There are exactly four records, in order: SEQ 0 and 1 with frames 0 and 1, SEQ 2 failed with ``SYNC_LOST`` alone and without data, and SEQ 3 with frame 2's decode against the model (status record and frame bytes), good. STATUS.SYNC goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK, where FLYWHEEL may fall between two reads at k = 2. At the end ``CNT_LOCK`` is 2, ``CNT_LOCK_LOSS`` 1, ``CNT_RECORDS`` 4, and ``CNT_GOOD`` and ``CNT_FAILED`` are as the records give.
     - Slips while two codewords decode; the buffer of a codeword ended by a re-acquisition
     - passes (4,858, 4,860 and 4,864 checks at rate 1/2, 5,069, 5,071 and 5,075 at rate 2/3)
   * - ``test-top-relock-ring-full-k2``, ``-k30``
     - The slip of ``test-top-relock-busy`` with the decoder backed up by a full ring, so that the codewords ahead of the one that FLYWHEEL starts wait in the channel store without a slot. Clean M = 16 frames at rate 1/2 with a limit of 2 and early stopping go in one at a time, each followed by 20,000 cycles without a beat, into a ring of two entries that software leaves unread, until one is dropped (``CNT_DROP_CW`` 1, one record written, sync in LOCK). Three accepted codewords then hold the buffers. One entry is read, so exactly one more record is written and the decoder takes one more codeword, and k = 2 or 30 silent beats and three frames follow back to back. The codeword started in FLYWHEEL is accepted and ended by the hit, and the first of the three frames is stored in its buffer. Ahead of the next marker ``NEXT_SEQ`` counts that codeword, sync is in VERIFY and nothing more is dropped. A marker later the provisional codeword has its sequence number and the codeword behind it is dropped, and so is the last (``CNT_DROP_CW`` 3 and ``CNT_DROP_BEAT`` 11,340 after the input), with no further record while the ring is full. Software then reads the ring: every accepted codeword has one record, in order, the frames against the model and good, the codeword ended by the slip with ``SYNC_LOST`` alone, and the provisional codeword last. Four accepted codewords then wait for the decoder at once: the two ahead, the one ended by the slip and the provisional one.
     - Slips while the decoder is backed up; the buffer of a codeword ended by a re-acquisition behind codewords that wait
     - passes (393 checks in each run)
   * - ``test-top-relock-two-slips``
     - Two late slips of 16 beats while the decoder can take two more codewords to decode. As in ``test-top-relock-ring-full``, clean M = 16 frames at rate 1/2 with a limit of 2 and early stopping go in one at a time into a ring of two entries until one is dropped. The first drop must be frame 7, so that three codewords with data are held by the decoder and the DMA besides the record in the ring and the three buffers, because the outcome below depends on that number. Five entries are then read one at a time, each giving one more record, so the decoder takes the three codewords that hold the buffers and has room for two more decodes beside the record that waits at the DMA. ``IRQ_STATUS`` is cleared and six frames follow: frames 0 and 1, 16 silent beats, frames 2 and 3, 16 silent beats, frames 4 and 5. On the input the two expected positions stay below ``LOCK_THR`` and only the markers reach ``ACQ_THR``. Frames 0 and 1 are decoded. The codeword that FLYWHEEL starts at the first slip is accepted, ended by the hit and taken without a decode, because the decoder holds only frames 0 and 1 besides the record at the DMA. Frames 2 and 3 then wait for a decision buffer. Whether the lost codeword of the second slip waits behind them or is taken past them is not visible in this test, because at most three codewords wait at the second hit either way, so frame 4's provisional codeword is stored in the buffer that the lost codeword gave back. Frame 5's codeword finds every buffer held and is dropped. Ahead of frame 3's marker sync is in VERIFY, ``NEXT_SEQ`` counts frames 0 and 1 and the first lost codeword, ``IRQ_STATUS`` shows LOSS alone and one loss is counted. Ahead of the second slip frames 2 and 3 have their sequence numbers and ``CNT_LOCK`` is 2. Ahead of frame 5's marker the second lost codeword has its number, nothing more is dropped (``CNT_DROP_CW`` 1, ``CNT_DROP_BEAT`` 3,780 from the first drop, ``IRQ_STATUS.DROP`` clear) and two losses are counted. In frame 5's codeword sync is in LOCK, frame 4 has its number, ``CNT_DROP_CW`` is 2 and ``IRQ_STATUS.DROP`` is set, and after the input ``CNT_DROP_BEAT`` is 7,560. STATUS.SYNC goes LOCK, FLYWHEEL, VERIFY, LOCK twice, and no record is written while the ring is full. After the ring is read every accepted codeword has one record, in order, the frames against the model and good and the two lost ones with ``SYNC_LOST`` alone. ``CNT_LOCK`` is 3, ``CNT_LOCK_LOSS`` 2, ``CNT_GOOD`` and ``CNT_FAILED`` are as the records give, and ``IRQ_STATUS`` has RECORD, LOCK, LOSS and DROP set.
     - Ring: a codeword that needs no decode taken by a backed-up decoder; Slot input; Sync states, Slips
     - passes (9,154 checks)
   * - ``test-top-record-limit``
     - Four late slips of 16 beats that reach the limit of four waiting codewords with a buffer free. After the hold and the five reads of ``test-top-relock-two-slips``, with the first drop again at frame 7, ``IRQ_STATUS`` is cleared and 16 silent beats come ahead of each of frames 0, 2, 4 and 6, with frames 0 to 7 otherwise back to back. The codewords that FLYWHEEL starts at the first two slips are taken without a decode and frames 0 and 1 are decoded, so the decoder holds four codewords whose records the DMA has not taken, besides the record that waits at the DMA. ``CTRL.ENABLE`` is cleared 1,000 beats into frame 2's provisional codeword, which is then discarded, and set again 1,000 beats into frame 3's codeword, which is therefore not accepted, so that no codeword waits ahead of the lost codeword of the third slip. That codeword waits, frames 4 and 5 wait behind it in two buffers, and the lost codeword of the fourth slip is the fourth waiting one and gives its buffer back at the hit. Frame 6's provisional codeword then finds four codewords waiting and a buffer free and is dropped, and so is frame 7's codeword after sync enters LOCK at its marker with nothing to commit. ``NEXT_SEQ``, STATUS.SYNC, ``CNT_DROP_CW``, ``CNT_LOCK``, ``CNT_LOCK_LOSS`` and ``IRQ_STATUS`` are read ahead of every slip and every marker behind one, and STATUS.SYNC and ``NEXT_SEQ`` also in frame 3's codeword. ``CNT_DROP_BEAT`` is read ahead of the third slip (3,780), at the end of frame 7's marker (7,560) and after the input (11,340), and STATUS.SYNC goes LOCK, FLYWHEEL, VERIFY, LOCK four times. After the ring is read every accepted codeword has one record, in order: frames 0, 1, 4 and 5 against the model and good, and the four lost codewords with ``SYNC_LOST`` alone. ``CNT_LOCK`` is 5 and ``CNT_LOCK_LOSS`` 4. A decoder that takes a codeword without a decode while it holds four, or stops taking at three, fails the reads ahead of frame 7's marker.
     - Slot input: the limit of four waiting codewords with a buffer free; Ring: a codeword that needs no decode taken while the decoder holds fewer than four
     - passes (10,728 checks)
   * - ``test-top-record-limit-lost``
     - Four lost codewords wait with every buffer free. After the hold and the five reads of ``test-top-relock-two-slips``, ``IRQ_STATUS`` is cleared and fourteen frames follow back to back in rounds of 16 silent beats and two frames, with frames 4 and 5 between the second and third rounds and no slip ahead of them. In each round the codeword that FLYWHEEL starts is accepted and ended by the hit. ``CTRL.ENABLE`` is cleared 1,000 beats into the provisional codeword behind the hit, which is then discarded without a record, and set again 1,000 beats into the codeword after the next marker, which is therefore not accepted. The lost codewords of the first two rounds are taken without a decode and frames 4 and 5 take the last two decision buffers, so the decoder then holds four codewords whose records the DMA has not taken. The lost codewords of the next four rounds wait. The first drop of the hold must be frame 7, for which this outcome holds. In the last round acceptance stays on, so frame 12's provisional codeword and frame 13's codeword each find four codewords waiting and every buffer free, and both are dropped. Ahead of every slip ``NEXT_SEQ``, STATUS.SYNC, ``CNT_DROP_CW``, ``IRQ_STATUS.DROP``, ``CNT_LOCK`` and ``CNT_LOCK_LOSS`` are read against the rounds so far, ahead of the marker behind it ``NEXT_SEQ`` counts the lost codeword and sync is in VERIFY, and in the codeword after that marker sync is in LOCK and ``NEXT_SEQ`` has not moved. ``CNT_DROP_CW`` is 2 ahead of frame 13's marker and 3 in its codeword, ``CNT_DROP_BEAT`` 7,560 at the end of that marker and 11,340 after the input, and STATUS.SYNC goes LOCK, FLYWHEEL, VERIFY, LOCK six times. After the ring is read every accepted codeword has one record, in order: the six lost ones with ``SYNC_LOST`` alone and frames 4 and 5 against the model and good. ``CNT_LOCK`` is 7, ``CNT_LOCK_LOSS`` 6 and ``IRQ_STATUS`` has RECORD, LOCK, LOSS and DROP set.
     - Slot input: the limit of four waiting codewords with every buffer free; Jobs: acceptance paused around a provisional codeword
     - passes (15,333 checks)
   * - ``test-top-revert-busy``
     - A false early hit while two codewords decode. One job of clean M = 16 codewords at rate 1/2 with a limit of 16 and early stopping off, on aperture 0 with a beat in every cycle, five frames back to back. The marker pulses are also placed 5 beats ahead of frame 2's marker, over the last 5 beats of frame 1 and the first 27 of frame 2's marker, which is left whole. The early hit enters VERIFY and its provisional codeword takes the third buffer, and frame 2's marker then returns sync to LOCK at the old position. The discarded provisional codeword gives that buffer back at once, so frame 2's codeword, which starts directly behind the check, is stored in it. Ahead of frame 3's marker sync is in LOCK, ``NEXT_SEQ`` is 3 and nothing is dropped. Frame 3's codeword then finds every buffer held (``CNT_DROP_CW`` 1 and ``CNT_DROP_BEAT`` 3,780 ahead of frame 4's marker, ``NEXT_SEQ`` still 3), and so does frame 4's (2 and 7,560 after the input). Records SEQ 0 to 2 carry frames 0, 1 and 2, ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, VERIFY, LOCK, and ``CNT_LOCK`` is 1 with no loss counted.
     - Slips: a false early hit costs nothing; Slot input: the buffer of a discarded codeword
     - passes (4,841 checks)
   * - ``test-top-sync-loss``
     - At M = 128, an erasure burst over one marker (FLYWHEEL, then LOCK at the next marker), then bursts over LOSS_COUNT consecutive markers: FLYWHEEL after the first and second miss with no loss counted, SEARCH and one loss at the third, whose codeword is not accepted. Clean input then gives VERIFY, and LOCK no later than the last beat of the second complete frame after the burst. STATUS.SYNC is sampled throughout, and the codewords behind erased markers are decoded against the model.
     - Corner case: marker hit by an erasure burst; loss and reacquisition with hysteresis
     - passes, lock 1.015 frame periods from the first whole marker after the last burst, 1.998 from its end
   * - ``test-top-axi-stall``
     - The AXI write channel (AW, W and B in turn) stalled while the next codewords arrive: the decision buffers fill, acceptance stops, codewords are dropped and counted, nothing accepted is lost, and traffic resumes in order when the stall ends. The slave-side protocol checker runs throughout.
     - Corner case: stalled AXI write channel
     - passes
   * - ``test-top-ring-full``
     - A ring of two entries that software frees one entry at a time, 6,000 cycles after each record, while clean M = 16 codewords keep arriving. While the ring is full no burst is issued and ``RING_WR_IDX`` stays, the first burst after each ``RING_RD_IDX`` write goes into entry ``RING_WR_IDX``, and the records come in order, contiguous, each once and against the model, with the records and ``CNT_DROP_CW`` adding up to the codewords sent. The one-cycle delay of an advance in the cycle of the full check is not aimed at, and the cycles from the advance to the first address are only reported.
     - Flow control
     - passes
   * - ``test-top-axi-err``
     - An error response on the second frame burst of a record in clean M = 16 traffic: ``STATUS.HALTED``, ``IRQ_STATUS.AXI_ERR``, ``CNT_AXI_ERR`` at 1, and no record in the next 20,000 cycles. A soft reset then clears the halt and writes a lost-to-reset record for every sequence number from the first unreported one up to ``LOST_UPTO``, the failed frame's included. The records before the error and those of the frames sent after the reset match the model, and all records are contiguous, each once.
     - Design review 7
     - passes
   * - ``test-top-soft-reset``
     - Four soft resets in each run, on seeds 21, 22 and 23, in clean M = 16 traffic with every codeword decoded to its limit of 3. Before each of the first three resets the slave holds AWREADY low for 400 cycles with AWVALID raised, or WREADY low for 300 cycles with a write beat offered. The fourth is requested while an address or beat is on offer to a slave that answers every address and beat within 2 cycles. The slave holds every response for 2,500 cycles, so that responses owed at the reset return after it. During the drain no new burst starts and every write beat first offered from the fourth cycle after the soft-reset write has its strobes cleared, and the protocol checker runs throughout. The records are contiguous, each once. After each reset the lost-to-reset records come first and lie below LOST_UPTO (NEXT_SEQ read during the reset), and with the records before the reset they cover every sequence number below it. The first record after them has SEQ equal to LOST_UPTO and carries the first frame taken after the reset, unless the codewords accepted after the reset are lost to the next one. Every record with data is issued after the responses of its own frame bursts, and every decoded record matches the model under its own job. At least one response must return after the reset of its burst.
     - Design review 5, 6 and 7; reset under traffic
     - passes on seeds 21, 22 and 23
   * - ``test-top-bresp-timeout``
     - With ``BRESP_TIMEOUT`` at 300 every response of two records returns in the last cycle that is in time, and no timeout is raised. Then one frame burst's response is withheld. Reads of ``CNT_BRESP_TIMEOUT`` and ``IRQ_STATUS`` on either side of the timeout must show 0 up to the cycle of the timeout and 1 from the cycle after, in their setup phase, ``o_irq`` rises two cycles after the timeout, ``STATUS.HALTED`` sets, the counter stays at 1 and no record follows. A soft reset keeps the halt. The hard reset clears it, and the next codewords are reported against the model.
     - Design review 5
     - passes
   * - ``test-top-cancel``
     - At M = 16 one run of 12 codewords with weak codewords (Ks = 0.5, limit 16) stopped by the watchdog (``WDOG_CYCLES`` 10,000), by an abort of the head job 1,500 cycles after the last beat of the codeword, and by a double flip armed into the extrinsic memory 1,500 cycles after its last beat, with clean codewords arriving behind each without a gap. The stopped codeword carries ``WATCHDOG``, ``ABORTED`` or ``ECC_DED``, is not good and matches the model's decisions of its last completed pass. The codeword filling at the abort is reported aborted without a decode, the waiting job takes the next codeword, and every clean codeword matches the model. ``CNT_WDOG``, ``CNT_EXT_DED``, ``CNT_DROP_CW`` and ``JOB_STATUS`` are checked. ``test-top-cancel-128`` runs the watchdog case at M = 128 (``WDOG_CYCLES`` 40,000, an all-erased codeword). That a cancelled codeword's resources wait for the SISO's acknowledgement is not observable at the ports and is not checked.
     - Design review 8
     - passes
   * - ``test-top-cancel-late``
     - At M = 16, three codewords of single-codeword jobs with early stopping off and a limit of 8 are stopped after at least one completed outer pass: two by an abort of their job id, 3,000 to 4,500 and 4,000 to 6,000 cycles after their last beat and after the job has ended by its count, and one by the watchdog at 5,500 cycles. The next codeword, of another job, arrives without a gap behind each. A stopped record carries ABORTED or WATCHDOG, is not good, has ITERS of at least 1 and the CRC_OK of its last completed pass, and carries the model's decisions of that pass when it has data. Every other codeword, noisy ones included, matches the model, CNT_WDOG is 1 and nothing is dropped. ``test-top-cancel-late-128`` runs the same at M = 128, with the abort delays and the watchdog limit three times as long.
     - Design review 8
     - passes at M = 16 and 128
   * - ``test-top-reset``
     - The hard reset alone and then the soft reset alone, each in mid-traffic on every port: codewords filling and decoding on the slot input, user frames taken by the encoder and their codewords on the encoded output, and write bursts out under random back-pressure and response delays. While the datapath reset is asserted (``o_slot_tready`` low, for exactly 4 cycles) ``o_data_tready``, AWVALID and WVALID are low and ``o_tx_tvalid`` is high only for the beat that was on offer when the reset began. In the first cycle after each reset a slot beat is taken and an APB transfer is under way (an ID read in its access phase after the hard reset). After the soft reset the records are checked as in ``test-top-soft-reset``, and the encoder drops the rest of the interrupted user frame and encodes the following frames as the model. After the hard reset the registers read their reset values, a write whose access phase falls in the reset waits for PREADY and acts in the first cycle after it, and the frames sent after it are decoded and encoded as the model, from the first frame whose marker arrives after CTRL.ENABLE is set.
     - Resets
     - passes
   * - ``test-top-encoder``, ``-modes``
     - Every encoded beat and TLAST against the model's encoder, and every user TLAST taken before the first encoded beat of its frame. At M = 16 and each rate, two frames offered back to back with the output always ready: no cycle without a beat from the first beat to the last TLAST, and TLASTs exactly one frame period (3,812 cycles) apart. Then, with i_tx_tready low 25% of the time and gaps in the user beats, frames of wrong length: 900 and 1,000 bytes at rate 1/2, a 940-byte frame whose last TKEEP is 0xF7 (three bytes taken), one with TKEEP 0x3F on beat 50 (six bytes taken), and 1,200 bytes at rate 2/3, each encoded padded or cut as the interface specification gives, followed by a 1,255-byte frame. CNT_ENC_FRAMES and CNT_ENC_LEN_ERR keep their values halfway through the short frame's output and count it after its TLAST, and at the end CNT_ENC_LEN_ERR is 5 and IRQ_STATUS.ENC_LEN_ERR is set. ``-modes`` encodes one frame at each of M = 32, 64 and 128 and both rates, with ENC_CTRL written for the next frame while the last one is still encoded.
     - Design review 3
     - passes, one frame per 3,812 cycles at M = 16 at both rates
   * - ``test-top-loopback``
     - Registers after the hard reset (ID, PARAMS, reset values, read-back, strobes, PSLVERR). Three user frames at M = 16 through the encoder and the loopback while the slot input carries noise that must be ignored: lock, records against the model, counters and interrupts. Then loopback off and two frames on the encoded output under back-pressure, against the model's encoder. ``test-top-loopback-stall`` sends ten frames through the loopback with the write data channel held for 40,000 cycles after the first record: user beats are still waiting at the end of the stall, so the encoder was held, ``CNT_DROP_CW`` and ``CNT_DROP_BEAT`` stay 0 and every frame gets its record once, against the model.
     - Loopback
     - passes
   * - ``test-top-loopback-switch``
     - External M = 16 input to LOCK, then CTRL.LOOPBACK set while an accepted codeword fills, without a soft reset. That codeword is reported failed with SYNC_LOST and no data, STATUS.SYNC reads SEARCH, and sync locks on the encoder's stream and its three frames decode. Back on the external input in mid-codeword, STATUS.SYNC reads SEARCH and then VERIFY at the next marker, a switch to loopback and back while the provisional codeword fills leaves no record, and lock comes at the second marker after the last switch. CNT_LOCK_LOSS and IRQ_STATUS.LOSS stay 0, and the external beats ignored in loopback are not counted as dropped.
     - Input switch
     - passes
   * - ``test-top-throughput``
     - Continuous input at M = 16, rate 1/2, a fixed 8 iterations and early stopping off: cycles per codeword measured against 12,000.
     - Throughput target
     - passes, 8,833 cycles per codeword
   * - ``test-top-init``
     - The smoke test from six random initial states (``+verilator+seed+`` 1 to 6).
     - Random initial state
     - passes
   * - ``test-top-irq``
     - The cycle of the ``RECORD`` event is found from ``o_irq`` while a status response is held on the B channel and released. A W1C write of ``IRQ_STATUS.RECORD`` one cycle before, in and one cycle after the cycle of the event leaves the bit at 1, 1 and 0, and ``o_irq`` rises two cycles after the event and falls two cycles after the late write. A write to ``CNT_RECORDS`` at the same three offsets leaves it at 1, 1 and 0. ``o_irq`` follows ``IRQ_ENABLE`` and W1C writes two cycles after their access phase (one cycle after the register changes).
     - Simultaneous requests
     - passes
   * - ``test-top-mix-loopback-31``, ``-32``, ``-33`` and 22 seeds from 100 to 137
     - A sequence of eight jobs, one for every PPM order and rate, drawn from the seed: the orders in random order, the two rates of an order one after the other, each job with its own iteration limit (1 to 4), early stopping, LLR scale (1.0 to 6.0), erasure metric and encoder pulse count (1 to 4). User frames go through the encoder and the loopback, with ``ENC_CTRL`` written for each job once the last frame of the job before has been taken, so M and rate change from one codeword to the next while the earlier ones decode. The first job of an order takes two codewords, because the first codeword after a sync restart is committed at the marker after it. Write data stalls of up to 8,000 cycles, response and address stalls and new ready rates and response delays come at random times. Software runs on ``o_irq``, or polls while the interrupts it needs are masked: it acknowledges ``IRQ_STATUS``, pushes the next job whenever the queue has room, writes the head job's thresholds into its order's fields of ``SYNC_ACQ`` and ``SYNC_LOCK``, reads the ring of 2 to 4 entries, and now and then writes a random ``IRQ_ENABLE`` and reads ``STATUS``. A soft reset comes at a random point once the input is idle, after three to six records with data. The job that waited at the reset then takes its frames from the first one (a job of one codeword is flushed or skipped there, so that a job of two follows the restart). The jobs ahead of it from the first one whose frames were not all sent and reported by the release then run again at the end. They include those whose frames were lost, the job that the reset ended before it took a codeword and the skipped job. A record whose response returns after the release does not count as reported, because it is written again as lost to reset. A second soft reset comes in the same way once a number of frames drawn from the seed (from one to all of them) has been sent for the jobs that run again, or for the last job of the sequence when none runs again, so that it can cut into their codewords in flight. On about half the seeds a third soft reset follows in the same way among the jobs that the second leaves undecoded. It is drawn apart from the other draws, so the run up to the second reset is the same with or without it. The jobs that the last reset leaves undecoded run again at the end in their turn, the copies of a copy included, and these last runs are not cut by a further reset. The run prints how many soft resets it made, which of them came after frames had been sent for jobs that the reset before left undecoded, and whether a reset came among the reruns of jobs left undecoded by a reset that itself came among reruns. The runs named in ``TOP_MIX_CHAIN`` fail when they do not reach that case. Every ``IRQ_STATUS`` read is checked against ``o_irq`` in its access phase, and every ``STATUS`` read for reserved bits, ``HALTED`` and ``SOFT_BUSY`` outside a reset. The records are contiguous and in ring order through the wraps, and software reads each once. Every record with data is the next frame sent, past only frames that a soft reset cut off, and matches the model under its own job byte for byte. Each of the eight orders and rates, and each job of the seed's sequence through itself or a copy run at the end, has at least one such record. Lost-to-reset records appear only below ``LOST_UPTO`` of a reset released before them. At the end ``CNT_RECORDS``, ``RING_WR_IDX``, ``NEXT_SEQ``, ``OLDEST_SEQ``, ``JOB_STATUS`` and ``STATUS`` are as the records give, nothing is dropped, no loss of lock is counted, ``CNT_LOCK`` lies between the locks the records need and the sync restarts, and ``CNT_GOOD``, ``CNT_FAILED`` and ``CNT_ENC_FRAMES`` lie within the bounds that the lost codewords leave. ``CNT_OVF_CW`` lies between the records that carry ``OVERFLOW`` and those plus the frames without a record that overflow in the model. The four ECC counters, ``CNT_WDOG``, ``CNT_AXI_ERR`` and ``CNT_BRESP_TIMEOUT`` read 0, and so does ``CNT_ENC_FRAMES`` on the slot input. Over every ``IRQ_STATUS`` read of the run, the last one included, ``RECORD``, ``JOB_END``, ``LOCK`` and ``SOFT_DONE`` are seen, and ``JOB_REJECT``, ``LOSS``, ``DROP``, ``ECC_SEC``, ``ECC_DED``, ``AXI_ERR``, ``TIMEOUT``, ``WDOG_STUCK`` and ``ENC_LEN_ERR`` never are. ``JOB_END`` is found set after an acknowledgement at least once and no more often than jobs were pushed. Every address carries ``AWID`` 0, ``AWCACHE`` 0011 and ``AWPROT`` 0. No burst is raised into an entry, and no write beat of it is accepted ahead of its address, while the ring is full under the last ``RING_RD_IDX`` written before that cycle. From the fourth cycle after the soft-reset write no new burst starts and every write beat first offered has its strobes cleared. The datapath reset lasts 4 cycles with AWVALID, WVALID and ``o_data_tready`` low, and a ``STATUS`` read issued behind the write shows ``SOFT_BUSY``. The frames sent between one reset and the next without a record are as many as the lost-to-reset records of the later one, plus at most one provisional codeword and the frames that the ingest did not take whole (cut by the stop of the slot input, or not yet counted in ``CNT_ENC_FRAMES`` through the loopback). The first bursts after the release are the 2-beat status bursts of the lost-to-reset records, one for each. A second status write into one entry is accepted only as the lost-to-reset record of the same ``SEQ``, behind a first write whose response returned after the release of the first reset following its address. Software acknowledges ``IRQ_STATUS`` and reads ``NEXT_SEQ`` and ``JOB_STATUS`` just ahead of the soft-reset write. When ``LOST_UPTO`` equals that ``NEXT_SEQ``, the head job ends at the reset (``LAST_END`` 3, ``LAST_JOB`` its id, one job fewer, ``JOB_END`` set), and with the queue empty ``JOB_STATUS`` keeps its value and ``JOB_END`` stays clear. Every ``JOB_STATUS`` read gives ``LAST_END`` 0 for a job that ended by its count, 1 for the flushed job and 3 for the job ended by the reset. Some ``STATUS`` reads are placed between reads of ``NEXT_SEQ`` and ``OLDEST_SEQ`` and around a ``JOB_STATUS`` read. ``JOB_ACTIVE`` must agree with ``JOB_STATUS.COUNT`` when both ``STATUS`` reads show the same bit, and ``BUSY`` must read 0 when the sequence numbers are equal and unchanged on both sides.
     - M or rate change between jobs with codewords in flight, under AXI stalls, interrupts, ring wrap and soft resets
     - passes on all 25 seeds on the present RTL, in 155,000 to 302,000 cycles a run (Random mix on further seeds). Fourteen runs make a third soft reset (seeds 100, 103, 104, 107, 109, 111, 114, 115, 119, 126, 131, 133, 135 and 137), and in each the second reset came among the jobs that the first left undecoded and the third among those that the second left undecoded. In the other eleven the second reset came among the jobs that the first left undecoded. Over these and the other seeds of ``make mix-seeds``, write beats were first offered during a drain, with strobes cleared, on seeds 103, 112, 115 and 135 only.
   * - ``test-top-mix-slot-31``, ``-32``, ``-33`` and 22 seeds from 100 to 137
     - As ``test-top-mix-loopback-*`` on the slot input, with frames from the model's Poisson channel (clean, decodable after several iterations, or failing at the limit, with clean markers) under the nominal SCALE and ERASE, limits of 3 or 4 (up to 5 at M = 64 and 128), stalls a quarter as long, and valid gaps of 45% of the cycles at M = 16 down to 15% at M = 128. The slot input is not back-pressured, so a frame also waits until ``NEXT_SEQ`` less the records written is at most two (one behind a codeword that waits for VERIFY), and no codeword is dropped.
     - M or rate change between jobs on the slot input, under AXI stalls, interrupts, ring wrap and soft resets
     - passes on all 25 seeds on the present RTL, in 181,500 to 294,000 cycles a run (Random mix on further seeds). Eight runs make a third soft reset (seeds 31, 104, 107, 109, 115, 122, 126 and 134), each among the jobs that the second left undecoded after the second came among those of the first, and in the other 17 the second reset came among the jobs that the first left undecoded. No write beat was first offered during a drain on any of these seeds or the other seeds of ``make mix-seeds``.
   * - ``test-top-drop-order``
     - Two clean M = 64 frames of a job with a fixed 8 iterations, a 100-cycle input gap behind them, and two M = 32 frames of a job of two codewords. The first M = 32 codeword waits for VERIFY in the third channel buffer, so the second is dropped whole (``CNT_DROP_CW`` 1, ``CNT_DROP_BEAT`` one codeword, ``NEXT_SEQ`` 3). Once the M = 64 records are written, three M = 16 frames of a job of two codewords follow from the expected M = 32 position. The marker misses there, and FLYWHEEL takes the codeword at the old position for the M = 32 job, whose record matches the model's M = 32 decode of those beats and which ends that job. The M = 16 search starts behind that codeword, so the third M = 16 frame's codeword is provisional when the input ends: 20,000 cycles later there are four records, ``NEXT_SEQ`` 4, ``JOB_ACCEPTED`` 0 and ``STATUS.SYNC`` at VERIFY. A fourth M = 16 frame commits it, and both M = 16 records match the model. ``CNT_LOCK`` is 3 and no loss of lock is counted.
     - Codeword dropped before an order change, the last codeword of a stream, an input gap at an order change
     - passes (about 100,000 cycles)
   * - ``test-top-enable-pause``
     - At M = 16 on clean input, a first job of two codewords ends by its count and two codewords then pass with the queue empty. They are neither accepted nor counted (``NEXT_SEQ`` 2, ``CNT_DROP_CW`` and ``CNT_DROP_BEAT`` 0), and ``STATUS.JOB_ACTIVE`` reads 0. A second job pushed in mid-codeword takes the codewords from the next one on. ``CTRL.ENABLE`` is then cleared in mid-codeword for two and a half frame periods under random AXI back-pressure. No codeword is accepted (``NEXT_SEQ``, ``JOB_ACCEPTED`` and ``JOB_STATUS`` keep their values), a record already started finishes, no address at offset 0 of an entry is raised from the second cycle after the access phase of the write (a record started in the access cycle raises its address in the next one), ``STATUS.SYNC`` stays at LOCK, and the decoded codewords keep their records (``STATUS.BUSY`` reads 1) until ``CTRL.ENABLE`` is set again in mid-codeword. The first record held back is then written within 2,000 cycles (200 in the run), the codewords from the next one on are accepted, and the six records match the model under their own jobs with nothing dropped. ``STATUS.BUSY`` reads 0 once every record is written, ``CNT_LOCK`` is 1 and no loss of lock is counted.
     - ``CTRL.ENABLE`` cleared during a job; codewords that arrive while no job accepts
     - passes (451 checks)
   * - ``test-top-late-error``
     - One soft reset as in ``test-top-soft-reset`` (clean M = 16 codewords, a limit of 3 without early stopping, random back-pressure), with every write response held from before the soft-reset write until 3,000 cycles later. Each response owed when the reset ends is returned as SLVERR or DECERR after it. ``STATUS.HALTED``, ``CNT_AXI_ERR``, ``CNT_BRESP_TIMEOUT``, ``IRQ_STATUS.AXI_ERR`` and ``IRQ_STATUS.TIMEOUT`` stay 0, and the records are checked as in ``test-top-soft-reset``: contiguous and each once, the lost-to-reset records first and below ``LOST_UPTO``, the first frame taken after the reset decoded first and every decoded record as the model.
     - Responses discarded after a soft reset, whatever their code
     - passes (875 checks)
   * - ``test-top-inj-arm``
     - At M = 16, clean codewords that pass at iteration 1, each sent once the input and the DMA are idle. A double flip armed into the channel store and replaced by a single one before the next write gives a record as the model with ``ECC_SEC``, a nonzero ``CNT_CH_SEC`` and no DED count. A double flip armed into both memories ahead of a soft reset, and one whose access phase falls in the datapath reset (placed from the delay between the write and the datapath reset measured at the first soft reset), leave the next codewords as the model with no ECC flag or count. Single flips armed into both memories then give ``ECC_SEC`` in the next record and raise both SEC counters. Across the first soft reset every RW register, ``NEXT_SEQ``, ``OLDEST_SEQ``, both ring indices and every counter keep their values, ``IRQ_STATUS`` gains only ``SOFT_DONE`` and ``JOB_END``, ``STATUS`` shows SEARCH with a job active, and neither soft reset counts a loss of lock.
     - Error injection arms; what the soft reset keeps
     - passes (615 checks)
   * - ``test-top-soft-stuck``
     - At M = 16 the write address channel is held with a record's address raised, and a soft reset is written. For 20,000 cycles the soft reset stays in its drain: ``CTRL.SOFT_RESET`` and ``STATUS.SOFT_BUSY`` read 1, ``SOFT_DONE`` stays 0, AWVALID stays high with its address, no burst is accepted, ``o_slot_tready`` stays high and no codeword is accepted or counted as dropped. A hard reset then ends it. A read of ``CTRL`` whose access phase falls in the reset completes in the first cycle after it with the reset value, a slot beat is taken in that cycle and AWVALID and WVALID are low. Thirty registers read their reset values, and three frames sent after a new job is pushed are decoded as the model from ``SEQ`` 0.
     - Soft reset held by an address that is never accepted; hard reset during a soft reset
     - passes (401 checks)
   * - ``test-top-loss-zero``
     - At M = 16 with ``SYNC_CFG`` written 0 (read back as 0), a marker erased by a burst after lock drops lock at once: ``STATUS.SYNC`` reads VERIFY, LOCK, SEARCH, VERIFY, LOCK and LOCK after the six markers, one loss is counted and flagged at the missed marker, its codeword is not accepted, and the other five records match the model.
     - ``SYNC_CFG.LOSS_COUNT`` of 0 acting as 1
     - passes (4,180 checks)
   * - ``test-top-faults-16-23``, ``-32-12``, ``-32-23``, ``-64-12``, ``-64-23``, ``-128-12``, ``-128-23``
     - One job of eight codewords at one order and rate (M = 16 at rate 2/3, and M = 32, 64 and 128 at both rates) with a limit of 6, the nominal SCALE and ERASE of the working signal and valid gaps in 10% of the cycles: a clean codeword that passes at iteration 1, a weak codeword from the model's Poisson channel that runs to the limit with a double flip armed into the extrinsic memory 0.4 frame periods after its last beat, a clean codeword behind it (good), a clean codeword with a double flip armed into the channel store a quarter period into its fill (ECC_DED, ITERS 0, no data), a clean codeword with one symbol of NZ_MAX + 1 firing slots (OVERFLOW and CRC_OK, failed), a codeword whose marker is erased by a burst that runs 12 beats into it (STATUS.SYNC at FLYWHEEL after it and LOCK at the next marker, decoded as the model), an all-erased codeword (runs to the limit, failed) and a clean last codeword (good). Every record is compared byte for byte with the model. In every record CRC_OK must equal the model's CRC of its decisions after ITERS iterations, and a good record must carry the bytes sent. CNT_GOOD, CNT_FAILED, CNT_OVF_CW, CNT_CH_DED, CNT_EXT_DED, CNT_LOCK 1, CNT_LOCK_LOSS 0, IRQ_STATUS and no drop.
     - Corner cases at the orders and rates that ``test-top-errors``, ``-errors-128`` and ``-ecc`` leave out: double-bit errors in both memories, symbol over NZ_MAX, marker hit by an erasure burst, all-erased codeword, CRC pass at iteration 1
     - passes at all seven orders and rates; the double flip in the extrinsic memory stops the weak codeword after one iteration (with data at M = 16 and 32, read in the inner pass, and without at M = 64 and 128, read in the outer pass)
   * - ``test-top-sync-loss-m32``, ``-m64``
     - As ``test-top-sync-loss`` at M = 32 rate 2/3 and at M = 64 rate 1/2, with the nominal SCALE and ERASE of the working signal: bursts from marker beat 8 to 40 beats into the codeword over the markers of frames 2, 4, 5 and 6. STATUS.SYNC, CNT_LOCK, CNT_LOCK_LOSS and IRQ_STATUS.LOSS after every marker, the trace SEARCH VERIFY LOCK FLYWHEEL LOCK FLYWHEEL SEARCH VERIFY LOCK, frame 6 not accepted, lock no later than the last beat of the second complete frame of clean input, every record against the model with the CRC check of ``test-top-faults-*``, and the clean codewords good.
     - Loss of lock with hysteresis and reacquisition at M = 32 and 64
     - passes, lock 1.011 (M = 32) and 1.013 (M = 64) frame periods from the first whole marker after the last burst, 1.994 and 1.997 from its end
   * - ``test-top-fault-mix``, ``-16-128``
     - Two jobs of three codewords queued back to back, M = 64 rate 2/3 then M = 16 rate 1/2 (``-16-128``: M = 16 rate 1/2 then M = 128 rate 2/3). Software sends each frame only when ``NEXT_SEQ`` less the records written, plus one behind a codeword that waits for VERIFY, is at most two. The write data channel is held from the first record until the new order's first codeword has been taken, so the old job's last codeword and the new job's first arrive during the hold, with one record written and ``NEXT_SEQ`` at 3. The old job's weak second codeword takes a double flip in the extrinsic memory in mid-decode, its third takes a double flip in the channel store while it fills, and the new job's second codeword has one symbol over NZ_MAX. Every record matches the model under its own job, with the CRC check of ``test-top-faults-*``. No codeword is dropped, CNT_LOCK is 2, CNT_LOCK_LOSS 0 and the queue is empty at the end.
     - Double-bit errors in both memories with a held write channel and an M and rate change with codewords in flight
     - passes, write data held 24,623 cycles (``fault-mix``), the weak codeword stopped after one iteration without data
   * - ``test-top-fault-change``, ``-64-32``
     - As ``test-top-jobs`` (``-64-32``: as ``test-top-jobs-64``), with three codewords in the new job. A double flip is armed into the extrinsic memory half an inner pass after the new order's first codeword is committed, while it and the old order's weak codeword decode side by side, and one into the channel store a quarter period into the new job's third codeword. Which codeword takes the extrinsic flip is not specified, so each of the two decoding codewords must either match the model or be stopped with ECC_DED as the model's decisions of its last completed iteration give, at most one of them is stopped, and one is stopped exactly when ``CNT_EXT_DED`` is nonzero. The channel-store flip stops its codeword with ITERS 0 and no data. The clean codewords of both jobs are good, with the CRC check of ``test-top-faults-*``, no drop, CNT_LOCK 2 and CNT_LOCK_LOSS 0.
     - Double-bit errors while codewords of two orders are in flight
     - passes; on seed 11 the extrinsic flip reaches the new order's first codeword, which stops in its first outer pass (ITERS 0, no data), and the old order's weak codeword decodes to its limit as the model
   * - ``test-top-erased-limit-128``
     - One job at M = 128 rate 2/3 with a limit of 16, early stopping and the reset ``WDOG_CYCLES``: a clean codeword, four all-erased codewords back to back on continuous input, and two clean codewords, each sent once ``NEXT_SEQ`` less the records written is at most two. Every accepted all-erased codeword is reported failed at ITERS 16 with the model's decisions and without WATCHDOG, the rest are dropped whole (records and ``CNT_DROP_CW`` add up to the frames sent, ``CNT_DROP_BEAT`` is one codeword a drop), the clean codewords are good, and the CRC check of ``test-top-faults-*`` holds for every record.
     - All-erased codeword at the largest limit; the decoder moves on without hanging
     - passes, 6 records and one all-erased codeword dropped
   * - ``test-top-ecc-32``, ``-ecc-64``
     - ``test-top-ecc`` at M = 32 and M = 64, rate 1/2.
     - Corner case at M = 32 and 64: single and double-bit errors in both memories
     - passes at M = 32 and 64
   * - ``test-top-enable-commit``
     - At M = 16 on clean input with a job of no count, the cycle in which a codeword is committed is found from ``NEXT_SEQ`` reads back to back on three codewords, each read at another phase, and must be the fourth cycle after the codeword's first beat on all three, as the interface specification gives it (a commit in cycle c shows in a read whose setup phase is in cycle c + 1 or later). A write clearing ``CTRL.ENABLE`` whose access phase is in the commit cycle of a later codeword leaves that codeword accepted, and one whose access phase is one cycle earlier leaves it out. ``CTRL.ENABLE`` is set again in mid-codeword each time, the next codeword is accepted, and the eleven records match the model with nothing dropped and one lock.
     - ``CTRL.ENABLE`` cleared in the cycle of a commit
     - passes (458 checks)
   * - ``test-top-sync-reset``
     - From the hard reset, with no job pushed and ``JOB_CFG`` at its reset value, clean M = 16 frames put ``STATUS.SYNC`` at VERIFY after the first marker and LOCK after the second, with ``CNT_LOCK`` and ``IRQ_STATUS.LOCK`` set and nothing accepted or dropped. A job of M = 16 pushed in mid-codeword takes the codewords from the next one on without a restart of sync, and the three records match the model.
     - Sync order before the first push after the hard reset
     - passes (198 checks)
   * - ``test-top-inj-own``
     - At M = 16 on clean codewords that pass at iteration 1, each sent with the input and the DMA idle. An arm of the extrinsic memory followed by a separate arm of the channel store raises both SEC counters, and the record matches the model with ``ECC_SEC``. A double arm of the extrinsic memory followed by a single arm of the channel store raises ``CNT_CH_SEC`` and ``CNT_EXT_DED`` but not ``CNT_CH_DED`` or ``CNT_EXT_SEC``, and the record carries ``ECC_DED`` and ``ECC_SEC`` and is not good.
     - Each memory keeps its own injection arm
     - passes (245 checks)
   * - ``test-top-busy-fill``
     - At M = 16, ``STATUS.BUSY`` is read back to back (over 1,000 reads in each window) while the first codeword of a job fills and waits for VERIFY up to four beats before the next marker ends, and while a codeword fills in LOCK with nothing else held, up to four beats before its last beat. Every read gives 0. ``STATUS.BUSY`` then reads 1 while the first and the third codeword decode and 0 once ``CNT_RECORDS`` counts the records, and the three records match the model.
     - ``STATUS.BUSY`` of codewords in the channel store
     - passes (5,257 checks)
   * - ``test-top-enc-soft``
     - Encoder alone at M = 16, rate 1/2. A soft reset is written just after a frame's TLAST is taken, and another while the codeword of a whole frame is on the encoded output (cut at beat 1,005). Each time the next frame is queued in the first cycle of the datapath reset. ``o_data_tready`` is low for the 4 cycles of the datapath reset and high in the first cycle after it, in which the new frame's first beat is taken. The frame before the reset never completes on the output, every beat sent of it matches the model, the frame after the reset is encoded whole as the model, and ``CNT_ENC_FRAMES`` counts only the frames after the resets.
     - Encoder at a soft reset; a user beat in the first cycle after the soft reset
     - passes (48 checks)
   * - ``test-top-resp-drain``
     - At M = 16 with write responses held, the write data channel is held once a frame burst is complete and the burst behind it is raised, and a soft reset is written. While the drain waits for the write data, the held response returns as SLVERR: ``CNT_AXI_ERR`` reads 1 and ``IRQ_STATUS.AXI_ERR`` and ``STATUS.HALTED`` read 1 before the datapath reset. The soft reset then clears the halt and keeps the count. At a second soft reset every response owed is turned into DECERR and released so that the first returns in the first cycle after the datapath reset. None of them is counted or halts the DMA. The records of both resets are checked as in ``test-top-soft-reset``, and every decoded record matches the model under its own job.
     - Write responses before the release and in the first cycle after the soft reset
     - passes (732 checks)
   * - ``test-top-ring-move``
     - At M = 16 under random AXI back-pressure, three records go into a ring of four entries at the default base. Once the ring is empty and no record is pending, ``RING_BASE`` moves to 0x12_3456_8800 (above 4 GiB, with bits 10..0 written as ones and read back as 0) and ``RING_ENTRIES`` to 6. ``RING_WR_IDX`` keeps its value 3, every later burst lies inside the new ring, the next five records go into entries 3, 4, 5, 0 and 1 of it, and all eight records match the model.
     - ``RING_BASE`` and ``RING_ENTRIES`` changed while the ring is empty; ring above 4 GiB
     - passes (410 checks)
   * - ``test-top-burst-limit``
     - At M = 16, rate 2/3, a job takes three clean codewords, and the slave accepts every address and beat at once but holds every write response from the first frame burst of the second record on. That record's status burst must not be issued while its frame responses are held. Its five frame bursts are then outstanding and the next decoded codeword waits, because the DMA keeps one record in progress. Soft resets then follow each other with the responses still held. After each of them the DMA must raise the lost-to-reset record of SEQ 1 (a 2-beat burst at offset 0x7E0 of entry 1) within 2,000 cycles, a bound of the testbench because the specification gives none, one more outstanding burst each time, until exactly 8 are outstanding. A further soft reset at the limit must raise no address in the next 5,000 cycles. The owed responses then return one at a time, those of frame bursts alternately OKAY and SLVERR and those of status bursts DECERR. The first lets the waiting record's address out, which brings the count back to 8. None of them is counted or halts the DMA, and ``CNT_RECORDS``, ``RING_WR_IDX``, ``OLDEST_SEQ`` and ``IRQ_STATUS.RECORD`` do not move. An SLVERR on the record's own response then halts the DMA and counts once in ``CNT_AXI_ERR``, and no burst follows in 5,000 cycles. A last soft reset clears the halt, the lost-to-reset records of SEQ 1 and 2 are written, and the three codewords of a second job match the model. ``BRESP_TIMEOUT`` is 50,000, every response returns within it, and no timeout is raised. The testbench fails the run in any cycle that has 8 bursts outstanding and an address raised without a response in the same cycle.
     - The limit of 8 outstanding write bursts; write responses owed across several soft resets
     - passes (649 checks), with 8 bursts outstanding for 5,341 cycles and the waiting address raised 5 cycles after the first response
   * - ``test-top-collide-jobs``
     - At M = 16 on clean input, with the commit cycle found as in ``test-top-enable-commit``, ``JOB_CMD`` writes whose access phase falls in the commit cycle of a codeword. A push with two jobs held, in the cycle in which the head job takes its last codeword, is refused with PSLVERR and ``IRQ_STATUS.JOB_REJECT``, and a push one cycle after the next count end is taken. A flush in the commit cycle of a job without a count keeps that codeword in the job, which ends by flush. A flush in the cycle in which the head job takes its last codeword ends it by count and leaves the waiting job at the head. An abort of the head job in a commit cycle stops the codeword taken in that cycle (ABORTED, ITERS 0, no data) and the one before it, which is still decoding. ``JOB_STATUS`` and ``NEXT_SEQ`` are read after each write, a codeword that arrives with the queue empty is not accepted, and the 17 records match the model under their own jobs.
     - Push, flush and abort in the cycle of a commit and of a count end
     - passes (609 checks)
   * - ``test-top-collide-soft``
     - At M = 16 on clean input, a soft reset written in the commit cycle of the head job's last codeword, with a second job waiting. The codeword is accepted (``NEXT_SEQ`` read during the reset counts it, and its record is lost to reset), the job ends by count, and the waiting job stays and takes the codewords after the reset. A second soft reset written one cycle before a commit in LOCK leaves that codeword out, ends the head job by the soft reset and counts no drop. Only codewords in flight at a reset are lost to it, and every other record matches the model under its own job.
     - Soft-reset write in the cycle of a commit and of a count end
     - passes (519 checks)
   * - ``test-top-collide-inj``
     - At M = 16, clean codewords with the input and the DMA idle. The delay from the soft-reset write to the datapath reset is measured on a first soft reset and used to place the arms of the next two. A double arm of both memories whose access phase is in the last cycle of the datapath reset is lost (no ECC count, records as the model). A single arm of both memories one cycle after the first cycle of the release, when the soft reset is complete, acts (``ECC_SEC`` in the next record as the model, and both SEC counters raised). Each placement is checked at ``o_slot_tready``.
     - Error-injection arm at the end of a soft reset
     - passes (358 checks)
   * - ``test-top-collide-ring``
     - At M = 16, a ring of two entries that software leaves full. With the next record held, a ``RING_RD_IDX`` write of the same index starts nothing. A write that frees an entry, and then one that wraps the read index to 0, each raise the record's first address the same number of cycles after their access phase, and none earlier. The DMA checks the ring in every cycle of the wait, so each write meets a check, but the first check of a record cannot be placed from the ports. The three records match the model.
     - ``RING_RD_IDX`` write in the cycle of the DMA's full check
     - passes (109 checks). The first address follows each write that frees an entry by 4 cycles, and no record starts earlier.
   * - ``test-top-abort-soft``
     - At M = 16 on clean input with a limit of 3 and early stopping off, an abort of the head job's id two cycles after the soft-reset write, while the drain waits on a held address with codewords of that id decoding, waiting and in the channel store. The soft reset has already ended that job, so ``JOB_STATUS`` keeps the soft reset as the end and the waiting job as the head, no record is written in the held drain, and ``CNT_FAILED`` stays 0. A second abort, of the next head job's id with its access phase in the datapath reset, likewise leaves ``JOB_STATUS`` and ``CNT_FAILED`` as they are. The codewords in flight at either reset are reported lost to it and never ``ABORTED``, and the jobs after the resets decode theirs as the model. An abort of the head job two cycles before a soft-reset write ends that job, so the soft reset then ends the waiting job and the queue is empty, and two codewords that follow are not accepted. An abort and a soft-reset write cannot meet in one cycle, because both are APB writes.
     - Abort during a soft reset
     - passes (952 checks)
   * - ``test-top-ring-first``
     - At M = 16 on clean codewords, a ring of three entries that software frees one entry at a time, with every write response 40 cycles after its last beat. The cycles from a status response to the first address of the record behind it, when that record waits for nothing, are measured once, and the cycles from a ``RING_RD_IDX`` write late in a full-ring wait to the first address on every such wait. The first full check of a record then lies that second figure less one before the start it would have without the wait. The read index is written one cycle before that check, in it and one cycle after it, each time for a record that finds the ring full behind the status response of the record ahead, placed from that burst's last beat. The three records must start 0, 1 and 2 cycles later than without the wait, and the nine records match the model.
     - ``RING_RD_IDX`` write in the first cycle of the DMA's full check
     - passes (284 checks). A record that waits for nothing starts 7 cycles after the status response ahead, and a late write 4 cycles before the first address, so the first full check is the fourth cycle after the response. The writes there give 7, 8 and 9 cycles.
   * - ``test-top-inj-release``
     - As ``test-top-collide-inj``, with a double arm of both memories whose access phase is in the first cycle after the datapath reset, while ``STATUS.SOFT_BUSY`` still reads 1. The arm is lost (no ECC count, records as the model). A single arm one cycle later acts (``ECC_SEC`` in the next record, both SEC counters raised).
     - Error-injection arm in the first cycle after the datapath reset
     - passes (358 checks)
   * - ``test-top-wdog-end``, ``test-top-abort-end``
     - At M = 16, clean codewords of single-codeword jobs with a limit of 2 and early stopping off, each decoding alone. The cycles of the pass ends from the last slot beat are taken from two codewords and must agree. The stop is then placed from them for one codeword each, as a ``WDOG_CYCLES`` write of 1, which expires a codeword that has run longer in the cycle after the access phase (``-wdog-end``), or as an abort of the codeword's job id (``-abort-end``), which acts as an expiry one cycle later. Expiries in the cycle of the end of the last outer pass (record as the model), one and two cycles before it (stopped with the pass counted, ``ITERS`` 2, ``CRC_OK`` and data, and cancelled, ``ITERS`` 1 without data), one and two cycles before the end of the first outer pass (``ITERS`` 1 with data, and ``ITERS`` 0 without), and in and one cycle before the end of the second inner pass (``ITERS`` 1). Each stopped record is compared with the model's status and decisions at its ``ITERS``, and ``CNT_WDOG`` and ``CNT_FAILED`` count the stopped codewords. The pass starts and ends are checked to have come where the calibration put them.
     - Watchdog expiry and abort in the cycle a decode pass ends
     - passes (368 and 350 checks). ``-wdog-end`` failed on the expiry in the end of the first outer pass until the iteration controller held an expiry from the done of an outer pass for its check, as it holds an abort.
   * - ``test-top-wdog-write``, ``test-top-wdog-zero``
     - As ``test-top-wdog-end``, with the limit written while the codeword decodes. ``-wdog-write`` takes each codeword's binding cycle from the iteration controller's take and writes a limit soon after it that expires the codeword one and two cycles before the end of its first outer pass and in the end of its last, so the count runs from the binding and not from the write. A limit of 1 written after the decode ended leaves the record as the model. ``-wdog-zero`` writes a limit of 500 before each codeword, 0 after its binding and 500 again in the cycle before, or two cycles before, the end of its last outer pass. The codeword then expires in the cycle after the write, so the count went on while the limit was 0.
     - ``WDOG_CYCLES`` write while codewords are in flight
     - passes (252 and 203 checks)
   * - ``test-top-enable-set``
     - As ``test-top-enable-commit``, with ``CTRL.ENABLE`` cleared in mid-codeword and set again with its access phase two cycles before, one cycle before and in the commit cycle of the next codeword in LOCK. Only the first of these codewords is accepted, the codeword behind each of the others is, ``NEXT_SEQ`` is read after each, and the twelve records match the model. The measured commit cycle must be the fourth cycle after the codeword's first beat, as the interface specification gives it.
     - ``CTRL.ENABLE`` set in the cycle of a commit
     - passes (473 checks)
   * - ``test-top-loopback-commit``
     - At M = 16 on the slot input in groups of three frames, with sync restarted between groups by a switch to the loopback and back while the input is idle, so that the first frame of every group is provisional. The cycle of its commit is found from ``NEXT_SEQ`` reads on three groups, each at another phase. It must be the fourth cycle after the last beat of the next marker. ``CTRL.LOOPBACK`` is then set in that cycle, two cycles before it and three cycles before it. The first two leave the provisional codeword accepted and decoded as the model. With the switch in the commit cycle, the codeword behind it was checked before the switch acted and is accepted as well and reported ``SYNC_LOST`` without a decode. Two cycles earlier it is not accepted, and three cycles earlier the provisional codeword takes no sequence number either. Sync is in SEARCH after each switch, ``IRQ_STATUS.LOSS`` stays 0 and every record matches the model.
     - ``CTRL.LOOPBACK`` switched in the commit cycle of a provisional codeword
     - passes (822 checks)
   * - ``test-top-flush-provisional``
     - At M = 16 on the slot input in groups of three frames, with sync restarted between groups as in ``test-top-loopback-commit``, so that the first frame of every group is provisional. Every job has a count of 0 and settings of its own, so each record shows its job. On the first group the provisional commit must lie within the bracket of ``NEXT_SEQ`` reads, at the fourth cycle after the last beat of the next marker. In each later group ``JOB_CMD`` is written with ``FLUSH`` and ``PUSH``, the next job staged, with its access phase in the commit cycle of the provisional codeword and 1, 2, 3, 4, 6 and 16 cycles before it. Each group is fed after the records of the earlier ones are written, so the codeword behind finds a free channel buffer. In the commit cycle the codeword is accepted by the flushed job and decoded under its settings. Earlier it is discarded without a record or sequence number. Whether the new job takes the codeword behind, whose first beat is checked in the commit cycle, depends on the gap between the jobs, which the interface specification gives only as at least one cycle, so the outcomes must agree with one gap length from 1 to 16, which the test reports, and some placement must show the new job at the head in the commit cycle. The frames of the later groups are noisy, with erasure bursts and a clean marker, and each is checked on the model before use: its decode under the job that should take it must change when only the other job's ``SCALE`` is used, and again when only its ``ERASE`` is. After each write there is no ``PSLVERR``, ``JOB_STATUS`` shows the flushed job ended by flush and the pushed job at the head, ``IRQ_STATUS.JOB_END`` is set without ``JOB_REJECT`` and sync is in LOCK. ``NEXT_SEQ`` and ``JOB_ACCEPTED`` give the codewords of each job, every record matches the model under its own job, nothing is dropped and ``CNT_LOCK`` counts one lock a group.
     - ``JOB_CMD`` with ``FLUSH`` and ``PUSH`` next to the commit of a provisional codeword
     - passes (1,268 checks). The provisional codeword is kept by the flushed job in the commit cycle and discarded from one cycle before it, and the outcomes match a gap of one cycle between the jobs.
   * - ``test-top-bresp-write``
     - At M = 16 with ``BRESP_TIMEOUT`` at 300, the write beats of a status burst are let through one at a time and its response is withheld. A write of 3,000 one cycle before the last beat is accepted holds the burst to the new limit: no timeout 600 cycles after the beat, and the response then returns and the record is written. A write of 3,000 in the cycle of the last beat of the next record's status burst holds it to the old limit. A write of 0 a hundred cycles later stops the check, so no timeout is raised 600 cycles after the beat, and 300 written again raises the timeout at once (``CNT_BRESP_TIMEOUT`` 1, ``STATUS.HALTED``, ``IRQ_STATUS.TIMEOUT``).
     - ``BRESP_TIMEOUT`` write in the cycle of a burst's last W beat
     - passes (92 checks)
   * - ``test-top-soft-halt-cycle``
     - At M = 16 on clean codewords with a limit of 3 and early stopping, in rounds of three frames. In each round the write address channel is held once the first two records are written, so that the third record's first address waits alone, and it is let through in a chosen cycle X. In the first round the next burst starts, and the first write beat is offered, two cycles after X. In each of the next three rounds a job is queued and the ``CTRL.SOFT_RESET`` write is placed with its access phase A three, two and one cycle before that burst start, the last with WREADY low for six cycles from A + 2. From A + 3 up to the datapath reset no burst starts and every write beat first offered has WSTRB 0. Beats first offered earlier carry the strobes of their place in the frame, the beat first offered in A + 2 and held stays unchanged until it is taken, and every burst started has all its beats with WLAST on the last. The burst start calibrated for A + 3 does not come, the one for A + 2 does, and beats are first offered in each of A + 1, A + 2 and A + 3, those of A + 1 and A + 2 with their strobes and those of A + 3 without. ``NEXT_SEQ`` gives ``LOST_UPTO`` after each reset, the held record of each round is lost to reset and every other record matches the model.
     - Soft-reset sequence, step 3: the cycle from which the drain stops bursts and clears strobes
     - passes (586 checks)
   * - ``test-top-bresp-halt-cycle``
     - As ``test-top-soft-halt-cycle``, with the write responses held and the first two addresses of the third record let through one at a time, so that the second handshake calibrates the start of the third burst and the first beat of the second. The first burst's response is returned as SLVERR in cycle b, three, two and one cycle before that burst start, the last with WREADY low for six cycles from b + 2. From b + 3 no burst starts and every write beat first offered has WSTRB 0, beats first offered in b + 1 and b + 2 keep their strobes, and every beat owed is sent with WLAST in place. No record is written in the next 3,000 cycles, ``CNT_AXI_ERR`` counts each error, and ``IRQ_STATUS.AXI_ERR`` and ``STATUS.HALTED`` are set until a soft reset clears the halt. The held record of each round is lost to reset and every other record matches the model.
     - AXI4 write master: the cycle from which an error response stops bursts and clears strobes
     - passes (759 checks)
   * - ``test-top-late-okay``
     - At M = 16 with ``BRESP_TIMEOUT`` at 400, the OKAY response of a status write is withheld and returned a set number of cycles after the write's last beat (cycle c), with ``RING_WR_IDX`` and ``CNT_RECORDS`` read back to back around it, so that each is read every fourth cycle. Returned in c + 400 the response is in time, every read agrees with ``RING_WR_IDX`` moving from the third cycle after the response and ``CNT_RECORDS`` from the fourth, ``IRQ_STATUS.RECORD`` and ``OLDEST_SEQ`` follow and no timeout is raised. Returned in c + 401, the cycle in which the timeout is raised, and after a hard reset in c + 700, the response commits nothing. ``RING_WR_IDX``, ``CNT_RECORDS`` and ``OLDEST_SEQ`` keep their values and ``IRQ_STATUS.RECORD`` stays clear for 3,000 cycles, while ``CNT_BRESP_TIMEOUT`` reads 1, ``IRQ_STATUS.TIMEOUT`` and ``STATUS.HALTED`` are set and ``CNT_AXI_ERR`` stays 0. After a second hard reset two records are written normally. Every status write carries its record's bytes as the model, the late ones included. ``test-top-timeout-halt-cycle`` returns error responses after the timeout.
     - A write response after its burst timed out
     - passes (383 checks)
   * - ``test-top-hit-last-beat``
     - At M = 16, eight clean frames back to back with a limit of 3 and early stopping. The last 32 beats of frame 2's codeword are replaced by the marker, so that a hit at ``ACQ_THR`` is completed by that codeword's last beat while sync is in LOCK. Frame 4's marker is erased, so that sync is in FLYWHEEL while frame 4's codeword fills, and its last 32 beats carry the marker as well. Frame 5's marker is also erased. The input is checked first: only the eight placed markers reach ``ACQ_THR``, and the checks at the markers of frames 4 and 5 and one frame period after the copy in frame 4 miss. ``STATUS.SYNC`` and ``MARKER_BEAT`` are read back to back throughout. Around the copy in frame 2 sync stays in LOCK, ``MARKER_BEAT`` shows frame 2's marker and then frame 3's and never the copy, and no loss of lock is counted. The copy in frame 4 ends that codeword, which is reported failed with ``SYNC_LOST`` alone and without data, and enters VERIFY with ``MARKER_BEAT`` at the copy's first beat. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, SEARCH, VERIFY, LOCK. The seven records are in order, frame 2's codeword decoded as it was received and the others good as the model, ``CNT_LOCK`` is 2, nothing is dropped and ``IRQ_STATUS.LOSS`` is set. ``CNT_LOCK_LOSS`` is 1, for the re-acquisition in FLYWHEEL and none for the VERIFY that misses.
     - Sync states: a marker hit completed by the last beat of a codeword, in LOCK and in FLYWHEEL
     - passes (12,470 checks)
   * - ``test-top-timeout-halt-cycle``
     - At M = 16 with ``BRESP_TIMEOUT`` at 300 on clean codewords with a limit of 3 and early stopping, in rounds of three frames, each after a hard reset but the first. The third record's first burst is written with its response held, its last beat accepted in cycle c, so the timeout is raised in t = c + 301, and the second address is held behind it. In the first round the second address and then the third are let through early to measure the lags to the next burst start and to each burst's first beat, and the responses return in time, with no timeout. In the next three rounds the second address is let through so that the next burst is due in t + 1, t and t - 1, the last with WREADY low for six cycles from t. From t + 1 no burst starts and every write beat first offered has WSTRB 0, beats first offered in t and earlier carry the strobes of their place in the frame, a beat held from t stays unchanged until it is taken, and every burst started has all its beats with WLAST on the last. ``IRQ_STATUS.TIMEOUT``, ``STATUS.HALTED`` and ``CNT_BRESP_TIMEOUT`` at 1 follow, ``CNT_AXI_ERR`` stays 0, no record is written after the timeout and the two before it match the model. Each round then goes on differently. With the burst due in t + 1, ``IRQ_STATUS.TIMEOUT`` and ``CNT_BRESP_TIMEOUT`` are cleared and stay 0 past the second burst's limit, and a SLVERR then returned for the timed-out burst counts in ``CNT_AXI_ERR`` and sets ``IRQ_STATUS.AXI_ERR`` while ``STATUS.HALTED`` stays 1. With the burst due in t, ``CNT_BRESP_TIMEOUT`` still reads 1 past the second burst's limit, and a ``CTRL.SOFT_RESET`` write in access phase A lets the held third address through so that its beats are first offered from A + 1. Those of A + 1 and A + 2 have WSTRB 0, because the halt has cleared them. The soft reset completes with ``STATUS.HALTED`` at 1, no timeout is raised past the limits of the bursts still owed, and the SLVERR of the timed-out burst returned after the reset neither counts nor sets ``IRQ_STATUS.AXI_ERR``. With the burst due in t - 1, a soft reset waits in its drain for the held third address (``CTRL.SOFT_RESET`` reads 1 and no datapath reset comes), and a SLVERR for the timed-out burst returned meanwhile counts and sets ``IRQ_STATUS.AXI_ERR``. The address is then let through, the soft reset completes and ``STATUS.HALTED`` stays 1.
     - AXI4 write master: the halt after a response timeout, the timeout raised once and error responses after it; Soft-reset sequence, step 3 under a halt
     - passes (782 checks)
   * - ``test-top-flywheel-verify``
     - At M = 16, fifteen clean frames with a limit of 3 and early stopping, and three re-acquisitions in FLYWHEEL, each a marker erased in LOCK followed by 5 silent beats ahead of the next frame, whose marker then enters VERIFY at the new position after a miss at the old one. In the first the next marker is at the new position, so VERIFY hits. In the second it is erased, so VERIFY misses, and sync searches and locks on the two markers after it. In the third the last 5 beats of the provisional codeword are dropped, so the next marker sits back at the old position, 5 beats ahead of the check beat, and VERIFY moves to it. The input is checked first: only the eleven whole markers reach ``ACQ_THR``, and the erased markers and the old positions stay below ``LOCK_THR``. ``STATUS.SYNC``, ``MARKER_BEAT``, ``CNT_LOCK_LOSS`` and ``CNT_LOCK`` are read in turn throughout. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK, FLYWHEEL, VERIFY, SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK. Every counter read agrees with the state read before or after it, with ``CNT_LOCK`` rising at each entry into LOCK and ``CNT_LOCK_LOSS`` at each hit that enters VERIFY from FLYWHEEL and nowhere else. ``MARKER_BEAT`` takes exactly the hits that sync acts on, in order, the marker back at the old position included. ``IRQ_STATUS.LOSS`` is set after each of the three hits, cleared in VERIFY and still clear once LOCK is regained. The fifteen records are in order: the codewords accepted in FLYWHEEL behind the erased markers decoded and good, the codeword started at the old position before each hit failed with ``SYNC_LOST`` alone and without data, none for the provisional codewords of the VERIFY that missed and of the VERIFY that moved, and the others good as the model, frame 12's codeword included. At the end ``CNT_LOCK`` is 4, ``CNT_LOCK_LOSS`` 3 and nothing is dropped.
     - Sync states: VERIFY entered from FLYWHEEL, a miss and a move in it
     - passes (30,198 checks). With ``+invert`` it fails on ``CNT_LOCK_LOSS``, as it must.
   * - ``test-top-second-slip-late``, ``-back``
     - At M = 16, eight clean frames with a limit of 3 and early stopping and ``IRQ_ENABLE.LOCK`` set. In LOCK 5 silent beats are inserted at codeword beat 1,900 of frame 2, a late slip that sync follows through FLYWHEEL into VERIFY, and one frame later, at the same codeword beat of frame 3, the timing slips again, 5 beats late (``-late``) or 5 beats early, back to the old position (``-back``). The input is checked first as in ``test-top-flywheel-verify``. The lock interrupt must rise no later than the last beat of the second complete frame after the second slip, two frame periods from the first beat of frame 4's marker (performance analysis, Lock time). ``STATUS.SYNC`` goes LOCK, FLYWHEEL, VERIFY, SEARCH, VERIFY, LOCK for ``-late`` (SEARCH may fall between reads) and LOCK, FLYWHEEL, VERIFY, LOCK for ``-back``, where frame 4's marker moves VERIFY. ``CNT_LOCK`` is 2 and ``CNT_LOCK_LOSS`` 1, ``IRQ_STATUS.LOCK`` and ``LOSS`` are set without ``DROP``, and the records are in order: frame 2 decoded as the ingest took it, the codeword started at the old position with ``SYNC_LOST``, and frames 4 to 7 good as the model.
     - Lock-regain target after two slips one frame apart
     - pass (2,721 and 2,719 checks), with lock 1.010 frame periods after the first whole marker that follows the second slip in both runs.
   * - ``test-top-verify-slip-m16-k40-j32``, ``-m16-k40-j40``, ``-m16-k20-j7``, ``-m32-k24-j24``, ``-m32-k33-j10``, ``-m64-k16-j5``, ``-m64-k12-j12``, ``-m128-k40-j40``, ``-m128-k30-j1``
     - At the M of the name, six clean frames back to back on aperture 0 with one beat in every cycle, one job with a limit of 8 and early stopping, ``LOSS_COUNT`` 2, 3 or 4 (in the order of the names: 2, 3, 4, 4, 2, 3, 2, 4, 3) and ``IRQ_ENABLE.LOCK`` set. Frames 0 and 1 give LOCK and ``IRQ_STATUS`` is then cleared. k silent beats ahead of frame 2's marker make a late slip, which sync follows through FLYWHEEL into VERIFY at the new position. j beats are then taken out at the middle of frame 2's codeword, so frame 3's marker comes j beats ahead of VERIFY's check beat, back at the old position when j = k. With j = 32 at M = 16 the marker ends on the provisional codeword's last beat and with j = 40 while it fills. The frame period of the model is checked against the specification's table (3,812, 6,112, 10,208 and 17,536 beats). The input is checked first: only the six markers reach ``ACQ_THR``, and frame 2's expected position and VERIFY's first check beat stay below ``LOCK_THR``. After frame 2's marker ``STATUS.SYNC`` is VERIFY, ``CNT_LOCK_LOSS`` 1, ``NEXT_SEQ`` 3 and ``IRQ_STATUS.LOSS`` set, which is cleared. The lock interrupt must rise no earlier than the end of frame 4's marker and no later than two frame periods, counted in beats taken, after the first beat of frame 3's marker (performance analysis, Lock time). ``STATUS.SYNC``, ``MARKER_BEAT``, ``CNT_LOCK_LOSS`` and ``CNT_LOCK`` are read in turn throughout. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK (FLYWHEEL may fall between reads for k below 16), every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes the six markers in order, the moved one included. Six records in order: frames 0 and 1, the codeword started at the old position with ``SYNC_LOST`` alone, then frames 3, 4 and 5 decoded as the model and good, SEQ 3 carrying frame 3's bytes. At the end ``CNT_LOCK`` is 2, ``CNT_LOCK_LOSS`` 1, nothing is dropped and ``IRQ_STATUS`` holds ``LOCK`` without ``LOSS`` or ``DROP``.
     - Sync states: a move in VERIFY entered from FLYWHEEL, back to the old position included; the loss counted once; lock-regain target after a second slip
     - pass (12,976 to 55,973 checks a run). Lock 3,850 beats (1.010 frame periods) after the first beat of frame 3's marker at M = 16, 6,182 (1.011) at M = 32, 10,342 (1.013) at M = 64 and 17,798 (1.015) at M = 128, against 7,624, 12,224, 20,416 and 35,072.
   * - ``test-top-acquire-slip-m16-j3``, ``-m16-j36``, ``-m32-j20``, ``-m64-j40``, ``-m128-j9``
     - As ``test-top-verify-slip``, with four frames and the second slip at the first acquisition: j beats are taken out of frame 0's codeword, so frame 1's marker comes j beats ahead of the check beat of the VERIFY that frame 0's marker entered from SEARCH. The lock interrupt must rise after the end of frame 2's marker and no later than two frame periods after the first beat of frame 1's marker. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, ``MARKER_BEAT`` takes the four markers, no loss is counted, ``CNT_LOCK`` is 1, and the three records are frames 1, 2 and 3 decoded and good, SEQ 0 carrying frame 1's bytes. Frame 0's provisional codeword leaves no record.
     - Sync states: a move in VERIFY entered from SEARCH; lock-regain target at acquisition
     - pass (9,054 to 38,282 checks a run). Lock 1.010, 1.011, 1.013 and 1.015 frame periods after frame 1's marker at M = 16, 32, 64 and 128.
   * - ``test-top-verify-miss-k2-j1``, ``-k6-j2``, ``-k10-j3``, ``-k14-j4``, ``-k18-j5``, ``-k22-j6``, ``-k26-j7``, ``-k30-j8``, ``-23-k16-j5``
     - At M = 16 and rate 1/2 (rate 2/3 with ``-23``), six clean frames back to back on aperture 0 with one beat in every cycle, one job with a limit of 16, early stopping off and a count of 0, and ``SYNC_ACQ``, ``SYNC_LOCK`` and ``SYNC_CFG`` read at their reset values. Codewords 0 and 1 are accepted and hold two buffers while they decode. k silent beats ahead of frame 2's marker make a late slip, and j silent beats 16 beats before the end of frame 2 put frame 3's marker j beats past VERIFY's check beat. The input is checked first as above. After frame 2's marker sync is in VERIFY, ``NEXT_SEQ`` is 3, ``CNT_LOCK_LOSS`` 1 and nothing is dropped, so frame 2's provisional codeword is stored. After frame 3's marker sync is in VERIFY again, ``NEXT_SEQ`` is still 3, nothing is dropped and neither ``IRQ_STATUS.LOSS`` nor ``DROP`` is set, so the buffer of the discarded codeword was given back at once. After frame 4's marker sync is in LOCK, ``NEXT_SEQ`` is 4, ``CNT_LOCK`` 2, ``CNT_DROP_CW`` 1 and ``IRQ_STATUS.DROP`` set, and ahead of frame 5's codeword ``CNT_DROP_BEAT`` is 3,780. An inner pass takes 945 steps of its segments in lockstep, so the 16 passes of codeword 0 outlast the input and frame 5's codeword is dropped as well: ``CNT_DROP_CW`` 2 and ``CNT_DROP_BEAT`` 7,560, with no record written before the last input beat. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, SEARCH, VERIFY, LOCK (FLYWHEEL for k below 16 and SEARCH may fall between reads), with the counters read between. Four records in order: frames 0 and 1, the codeword ended by the slip with ``SYNC_LOST`` alone, and SEQ 3 decoded from frame 3 as the model with frame 3's bytes. ``CNT_GOOD``, ``CNT_FAILED``, ``CNT_LOCK_LOSS`` 1 and ``IRQ_STATUS`` (``LOCK`` and ``DROP`` without ``LOSS``) at the end.
     - Slot input: a discarded provisional codeword gives its buffer back at once; Sync states: a miss in VERIFY counts no loss
     - pass (35,548 to 35,572 checks a run, 42,488 at rate 2/3). ``STATUS.SYNC`` showed SEARCH between the two VERIFY states at k = 10, 18 and 22.
   * - ``test-top-falsehit-true-m16``, ``-true-m64``, ``-true-m16-weak``
     - At the M of the name, four clean frames back to back on aperture 0 with one beat in every cycle, one job with a limit of 8 and early stopping, and ``IRQ_ENABLE.LOCK`` set. A copy of the marker is placed a third into frame 0's codeword, over beats that are otherwise silent. With ``-weak`` the first 32 - ``LOCK_THR`` pulses of frame 1's marker are erased, so that it reaches exactly ``LOCK_THR`` and stays below ``ACQ_THR``. The input is checked first: the markers and the copy reach ``ACQ_THR``, no other position does, and frame 1's marker reaches ``LOCK_THR``. Frame 0's marker enters VERIFY from SEARCH and the copy moves it: ``STATUS.SYNC`` reads VERIFY, ``MARKER_BEAT`` the copy's first beat, and ``NEXT_SEQ`` and ``CNT_LOCK`` 0. Frame 1's marker at the old check beat locks there as without the copy: the lock interrupt rises within ``LOCK_LATENCY`` beats of the end of frame 1's marker, ``MARKER_BEAT`` shows frame 1's marker, ``NEXT_SEQ`` is 1, ``CNT_LOCK`` 1, ``CNT_LOCK_LOSS`` 0 and ``IRQ_STATUS`` holds ``LOCK`` without ``LOSS`` or ``DROP``. ``STATUS.SYNC``, ``MARKER_BEAT``, ``CNT_LOCK_LOSS`` and ``CNT_LOCK`` are read in turn throughout. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes frame 0's marker, the copy and frames 1 to 3's markers in order. Three records in order, frames 1, 2 and 3 decoded as the model and good, SEQ 0 carrying frame 1's bytes. Frame 0's codeword and the copy's leave no record, and nothing is dropped.
     - Sync states: a false hit at ``ACQ_THR`` moves VERIFY, and the old check beat, checked with ``LOCK_THR``, confirms the old position with a lock counted; Alignment: ``MARKER_BEAT`` takes the move
     - pass (9,077, 22,648 and 9,076 checks)
   * - ``test-top-falsehit-pending-m16``, ``-pending-m32``
     - As ``test-top-falsehit-true``, with a second copy whose last beat comes 48 beats ahead of frame 1's marker, while the check of the old position is pending. After each copy ``STATUS.SYNC`` reads VERIFY and ``MARKER_BEAT`` the first copy. ``MARKER_BEAT`` never shows the second copy, and the outcome is that of ``test-top-falsehit-true``.
     - Sync states: a hit at ``ACQ_THR`` does not move VERIFY while a check of an old position is pending
     - pass (9,091 and 13,911 checks)
   * - ``test-top-falsehit-false-m16``, ``-false-m128``
     - At the M of the name, with the job and interrupt enable of ``test-top-falsehit-true``. The input starts with the codeword beats of two spare frames, which carry no marker. A copy of the marker an eighth of a codeword into them enters VERIFY from SEARCH, and a second copy half a codeword later moves VERIFY. Four clean frames follow from one frame period, one marker and an eighth of a frame period after the second copy. The input is checked first: the copies and the markers reach ``ACQ_THR``, no other position does, frame 1's marker reaches ``LOCK_THR``, and the old check beat and the second copy's check beat stay below ``LOCK_THR``. After the first copy ``STATUS.SYNC`` reads VERIFY with ``MARKER_BEAT`` at the copy, and after the second copy and again after the old check beat VERIFY with ``MARKER_BEAT`` at the second copy and no loss counted. After the second copy's check ``STATUS.SYNC`` reads SEARCH, with ``NEXT_SEQ`` 0, no loss counted and ``IRQ_STATUS`` holding neither ``LOCK``, ``LOSS`` nor ``DROP``. The lock interrupt rises within ``LOCK_LATENCY`` beats of the end of frame 1's marker and no later than two frame periods after the first beat of frame 0's marker, and ``NEXT_SEQ`` is then 2. ``STATUS.SYNC`` goes SEARCH, VERIFY, SEARCH, VERIFY, LOCK, every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes both copies and then the four markers. Four records in order, frames 0 to 3 decoded as the model and good. At the end ``CNT_LOCK`` is 1, ``CNT_LOCK_LOSS`` 0 and nothing is dropped.
     - Sync states: a false hit in VERIFY on a false position, VERIFY held to the new position until its own check; no loss counted for a move or a miss; lock time after the false hits
     - pass (12,471 and 53,777 checks). Lock 3,850 beats (1.010 frame periods) after the first beat of frame 0's marker at M = 16 and 17,798 (1.015) at M = 128.
   * - ``test-top-falsehit-flywheel-m16``, ``-flywheel-m64-weak``
     - At the M of the name, five clean frames with the job and interrupt enable of ``test-top-falsehit-true``. Frames 0 and 1 give LOCK and ``IRQ_STATUS`` is then cleared. 24 silent beats ahead of frame 2's marker make a late slip, which sync follows through FLYWHEEL into VERIFY at frame 2's marker. A copy of the marker a third into frame 2's codeword moves VERIFY, and frame 3's marker sits at the old check beat (with ``-weak`` at exactly ``LOCK_THR``, as above). The input is checked first: the markers and the copy reach ``ACQ_THR``, no other position does, frame 3's marker reaches ``LOCK_THR`` and frame 2's expected position stays below it. After frame 2's marker ``STATUS.SYNC`` is VERIFY, ``CNT_LOCK_LOSS`` 1, ``NEXT_SEQ`` 3 and ``IRQ_STATUS.LOSS`` set, which is cleared. After the copy ``STATUS.SYNC`` is VERIFY, ``MARKER_BEAT`` at the copy, ``NEXT_SEQ`` 3, ``CNT_LOCK_LOSS`` still 1 and ``IRQ_STATUS.LOSS`` clear. Frame 3's marker locks: the second lock interrupt rises within ``LOCK_LATENCY`` beats of the end of frame 3's marker, ``NEXT_SEQ`` is 4, ``CNT_LOCK`` 2, ``CNT_LOCK_LOSS`` 1 and ``IRQ_STATUS`` holds ``LOCK`` alone. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK, every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes frames 0 to 2's markers, the copy, then frames 3 and 4's markers. Five records in order: frames 0 and 1, the codeword started at the old position with ``SYNC_LOST`` alone, then frames 3 and 4 decoded as the model and good. Frame 2's codeword leaves no record and nothing is dropped.
     - Sync states: a move in a VERIFY entered from FLYWHEEL, the old check beat confirming it with a lock counted and the loss counted once
     - pass (11,070 and 27,837 checks)
   * - ``test-top-falsehit-busy-m16``, ``-busy-m32``
     - As ``test-top-falsehit-flywheel`` with six frames, one job with a limit of 16 and early stopping off, and ``SYNC_ACQ``, ``SYNC_LOCK`` and ``SYNC_CFG`` read at their reset values. Codewords 0 and 1 hold two buffers for the whole input, which no record written before the last input beat confirms. Frame 2's provisional codeword takes the third buffer, the copy's provisional codeword takes it at the move, and frame 3's codeword at the old check beat, so that ``CNT_DROP_CW`` is still 0 after the copy and after frame 3's marker, with ``NEXT_SEQ`` at 4. Frames 4 and 5 find every buffer held: ``CNT_DROP_CW`` is 1 after frame 4's marker with ``IRQ_STATUS.DROP`` set, ``CNT_DROP_BEAT`` is one codeword ahead of frame 5's codeword, and both are doubled at the end. Four records in order: frames 0 and 1, the codeword ended by the slip, then frame 3 decoded as the model. ``CNT_GOOD`` 3, ``CNT_FAILED`` 1, ``CNT_LOCK`` 2, ``CNT_LOCK_LOSS`` 1 and ``IRQ_STATUS`` holding ``LOCK`` and ``DROP`` at the end.
     - Slot input: the provisional codeword discarded by a move of VERIFY, and the one discarded at the old check beat, give their buffers back at once
     - pass (35,530 and 49,905 checks)
   * - ``test-top-early-slip-m16-e32``, ``-m16-e33``, ``-m16-e200``, ``-m16-e1906``, ``-m32-e64``, ``-m32-e65``, ``-m32-e3056``, ``-m64-e128``, ``-m64-e5104``, ``-m128-e256``, ``-m128-e8768``
     - At the M of the name, seven clean frames back to back on aperture 0 with one beat in every cycle, one job with a limit of 4 and early stopping, ``LOSS_COUNT`` 1 to 4 (in the order of the names: 1, 2, 3, 4, 4, 1, 2, 3, 1, 2, 3) and ``IRQ_ENABLE.LOCK`` set. Frames 0 to 2 give LOCK and ``IRQ_STATUS`` is cleared after frame 1's marker. e beats, from the marker length to half a frame period, are then taken out of the middle of frame 2's codeword, so frame 3's marker comes e beats early and completes its hit while frame 2's codeword fills at the old position (on its last beat when e is the marker length). The input is checked first: only the seven markers reach ``ACQ_THR``, and frame 3's expected position stays below ``LOCK_THR``. From frame 2's marker up to frame 3's expected position every ``STATUS.SYNC`` read is LOCK and every ``MARKER_BEAT`` read frame 2's marker. After the expected position ``STATUS.SYNC`` is VERIFY, whatever ``LOSS_COUNT`` holds, ``MARKER_BEAT`` the first beat of frame 3's marker in every read up to frame 4's marker, ``CNT_LOCK_LOSS`` 1, ``NEXT_SEQ`` 3, nothing dropped and ``IRQ_STATUS`` holding ``LOSS`` without ``LOCK`` or ``DROP``. The lock interrupt must rise within ``LOCK_LATENCY`` beats of the end of frame 4's marker, one frame period after the kept hit, and no later than two frame periods, counted in beats taken, after the first beat of frame 3's marker (performance analysis, Lock time). ``NEXT_SEQ`` is then 4, ``CNT_LOCK`` 2 and ``IRQ_STATUS`` holds ``LOCK`` alone. ``STATUS.SYNC``, ``MARKER_BEAT``, ``CNT_LOCK_LOSS`` and ``CNT_LOCK`` are read in turn throughout. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, VERIFY, LOCK, every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes the markers of frames 0 to 6 in order. Six records in order: frames 0 and 1, frame 2's codeword as the ingest took it, decoded as the model and failed without ``SYNC_LOST``, then frames 4, 5 and 6 good as the model with their bytes. Frame 3's codeword is not taken. At the end ``CNT_GOOD`` is 5, ``CNT_FAILED`` 1, ``CNT_LOCK`` 2, ``CNT_LOCK_LOSS`` 1 and nothing is dropped.
     - Slips: an early marker of the marker length or more kept while a codeword fills, VERIFY entered at it by the miss at the expected position without a count toward ``LOSS_COUNT``, the codewords taken; Sync states: LOCK; Alignment: ``MARKER_BEAT`` at the kept marker; lock-regain target after an early slip
     - pass (14,909 to 70,381 checks). Lock 1.010 frame periods after the first beat of frame 3's marker at M = 16, 1.011 at M = 32, 1.013 at M = 64 and 1.015 at M = 128
   * - ``test-top-early-ahead-m16-e200``, ``test-top-early-behind-m32-e1000``
     - As ``test-top-early-slip`` with 200 beats early at M = 16 and ``LOSS_COUNT`` 2, and 1,000 beats early at M = 32 and ``LOSS_COUNT`` 3, with a copy of the marker that reaches ``ACQ_THR`` while frame 2's codeword fills as well. With ``-ahead`` it lies in frame 2's codeword ahead of the cut, so LOCK keeps the copy and then frame 3's marker, the outcome is that of ``test-top-early-slip`` and ``MARKER_BEAT`` never shows the copy. With ``-behind`` it lies in frame 3's codeword behind its marker, still inside frame 2's codeword at the old position, so LOCK keeps frame 3's marker and then the copy. The miss at the expected position enters VERIFY at the copy, with ``MARKER_BEAT`` at its first beat and one loss counted. Frame 4's marker moves VERIFY and the copy's check beat misses, so the lock interrupt rises within ``LOCK_LATENCY`` beats of the end of frame 5's marker, with ``NEXT_SEQ`` then 5. No lock-time bound applies there, because the copy is not clean input. The records are those of ``test-top-early-slip``, frame 4's codeword committed at frame 5's marker.
     - Slips: the last of several hits kept while a codeword fills; Sync states: a move in a VERIFY entered at a kept hit
     - pass (16,054 and 24,557 checks). ``-ahead`` locks 1.010 frame periods after the first beat of frame 3's marker
   * - ``test-top-early-false-m16``, ``-false-m64``
     - At the M of the name, six clean frames back to back with the job and interrupt enable of ``test-top-early-slip`` and ``LOSS_COUNT`` 2 (M = 16) or 3 (M = 64). Copies of the marker lie at a third and at two thirds of frame 2's codeword, over beats that are otherwise silent, and frame 4's marker is erased. The input is checked first: the copies and every marker but frame 4's reach ``ACQ_THR``, no other position does, frame 4's expected position stays below ``LOCK_THR``, and frame 2's codeword with the copies passes its CRC in the model. From frame 2's marker up to frame 3's every ``STATUS.SYNC`` read is LOCK and every ``MARKER_BEAT`` read frame 2's marker. After frame 3's marker sync is in LOCK with ``MARKER_BEAT`` at it, ``NEXT_SEQ`` 4, no loss counted and ``IRQ_STATUS`` holding neither ``LOCK``, ``LOSS`` nor ``DROP``. The miss at frame 4's erased marker enters FLYWHEEL, not VERIFY at a copy, with ``MARKER_BEAT`` still at frame 3's marker, and frame 5's marker returns to LOCK. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, LOCK, every counter read agrees with the state read next to it, ``MARKER_BEAT`` takes every marker but frame 4's and never a copy, and the lock interrupt rises once. Six records in order, frames 0 to 5 decoded as the model and good, frame 2 with the copies in it. At the end ``CNT_GOOD`` is 6, ``CNT_LOCK`` 1, ``CNT_LOCK_LOSS`` 0 and nothing is dropped.
     - Slips: a false hit at ``ACQ_THR`` in LOCK costs nothing when the expected marker is there, and the hit at the expected position drops the kept position
     - pass (13,614 and 34,644 checks)
   * - ``test-top-discard-move-k2-j1``, ``-move-k30-j20``, ``-move-23-k16-j1``, ``-move-23-k9-j20``, ``-miss-k2-j1``, ``-miss-k30-j8``, ``-miss-23-k5-j1``, ``-miss-23-k24-j8``
     - At M = 16 and rate 1/2 (rate 2/3 with ``-23``), eleven clean frames back to back on aperture 0 with one beat in every cycle, one job with a limit of 2, early stopping and a count of 0, ``SYNC_ACQ``, ``SYNC_LOCK`` and ``SYNC_CFG`` read at their reset values, and a ring of two entries that software does not read. Codeword 0's record fills the ring, the decoder takes codewords 1 to 3, and codewords 4 and 5 wait in two buffers: ahead of frame 6's expected position sync is in LOCK, ``NEXT_SEQ`` is 6, ``RING_WR_IDX`` 1, one record is written and nothing is dropped. k silent beats ahead of frame 6 make a late slip. The codeword that FLYWHEEL starts at the old position in the third buffer is ended with ``SYNC_LOST`` by frame 6's hit and still waits, and frame 6's provisional codeword is stored in the buffer it gave back: after frame 6's marker sync is in VERIFY, ``NEXT_SEQ`` is 7, one loss is counted, nothing is dropped and ``IRQ_STATUS.LOSS`` is set. With ``-move`` j beats are taken out of the middle of frame 6's codeword, so frame 7's marker moves VERIFY j beats ahead of its check beat. With ``-miss`` j silent beats are put in there, so VERIFY misses at its check beat and frame 7's marker enters it again j beats later. Either discards frame 6's codeword, which then no longer waits, so three codewords wait and frame 7's provisional codeword is stored: after frame 7's marker sync is in VERIFY, ``NEXT_SEQ`` is still 7, ``CNT_DROP_CW`` and ``CNT_DROP_BEAT`` are 0 and ``IRQ_STATUS.DROP`` is clear. Frame 8's marker commits frame 7's codeword as SEQ 7, and frame 8's codeword finds four codewords waiting and is dropped: sync is in LOCK, ``NEXT_SEQ`` is 8, ``CNT_DROP_CW`` 1, ``CNT_LOCK`` 2 and ``IRQ_STATUS.DROP`` set. Software then reads every entry, ``CNT_DROP_BEAT`` is 3,780 ahead of frame 9's codeword, and frames 9 and 10 are accepted. The input is checked first: only the eleven markers reach ``ACQ_THR``, and frame 6's expected position and VERIFY's check beat stay below ``LOCK_THR``. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK, with SEARCH and VERIFY after the miss in ``-miss`` (FLYWHEEL for k below 16 and SEARCH may fall between reads), every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes the eleven markers in order. Ten records in order: frames 0 to 5, SEQ 6 with ``SYNC_LOST`` alone, then SEQ 7 to 9 with the bytes of frames 7, 9 and 10, each decoded as the model and good. At the end ``CNT_GOOD`` is 9, ``CNT_FAILED`` 1, ``CNT_LOCK_LOSS`` 1, ``CNT_DROP_CW`` 1, ``CNT_DROP_BEAT`` 3,780, and ``IRQ_STATUS`` holds ``LOCK`` and ``DROP`` without ``LOSS``.
     - Slot input: a discarded provisional codeword no longer counts among the waiting codewords, at a move and at a miss in VERIFY; Ring: a full ring backs up the decoder and no accepted codeword is lost
     - pass (22,640 to 22,782 checks)
   * - ``test-top-discard-revert-k12-j16``
     - As ``test-top-discard-move`` at rate 1/2 with k = 12, up to the slip. Frame 7's marker commits frame 6's codeword as SEQ 7, and frame 7's codeword finds four codewords waiting and is dropped: sync is in LOCK, ``NEXT_SEQ`` is 8, ``CNT_DROP_CW`` 1, ``CNT_LOCK`` 2 and ``IRQ_STATUS.DROP`` set, which is cleared. One entry is then read, which gives one more record, and the decoder takes codeword 4 and decodes it while frame 7's codeword goes by, so three codewords wait and a buffer is free. A copy of the marker 16 beats ahead of frame 8's marker (over the last 16 beats of frame 7's codeword and added to frame 8's own marker beats) enters VERIFY between two codewords in LOCK, and its provisional codeword is stored. Frame 8's marker at the expected position then returns sync to LOCK and discards it, and frame 8's codeword, whose first beat directly follows, is stored as SEQ 8: ahead of the copy sync is in LOCK with two records, ``RING_WR_IDX`` 0, ``NEXT_SEQ`` 8 and ``CNT_DROP_CW`` 1, and after frame 8's marker ``NEXT_SEQ`` is 9, ``CNT_DROP_CW`` still 1, ``CNT_LOCK`` 2, ``CNT_LOCK_LOSS`` 1 and neither ``IRQ_STATUS.LOSS`` nor ``DROP`` set. The input is checked first: the markers and the copy reach ``ACQ_THR``, no other position does, and frame 6's expected position stays below ``LOCK_THR``. ``STATUS.SYNC`` goes SEARCH, VERIFY, LOCK, FLYWHEEL, VERIFY, LOCK, VERIFY, LOCK (FLYWHEEL and the VERIFY of the copy may fall between reads), every counter read agrees with the state read next to it, and ``MARKER_BEAT`` takes the eleven markers in order, with the copy read, if at all, between frames 7 and 8. Eleven records in order: frames 0 to 5, SEQ 6 with ``SYNC_LOST`` alone, then SEQ 7 to 10 with the bytes of frames 6, 8, 9 and 10, each decoded as the model and good. At the end ``CNT_DROP_CW`` is 1, ``CNT_DROP_BEAT`` 3,780, and neither ``IRQ_STATUS.LOSS`` nor ``DROP`` is set.
     - Slot input and Slips: the provisional codeword of a false early hit, discarded at the return to LOCK, gives its buffer and its place among the waiting codewords back at once
     - pass (22,687 checks)

Run with ``+invert``, each of the tests from ``test-top-abort-soft`` to
``test-top-second-slip-late`` above turns one of its expectations around (the
outcome on one side of the meeting) and must then fail. From
``test-top-soft-halt-cycle`` on they take the halt from A + 2, b + 2 or t,
the response in c + 401 as committed, the codeword ended in FLYWHEEL as
decoded, and a loss counted at every miss of a VERIFY entered from FLYWHEEL.

Run with ``+invert``, ``test-top-falsehit-true`` and ``-pending`` expect no ``MARKER_BEAT`` value at the first copy, ``-false`` a loss counted at the miss of the old check beat, ``-flywheel`` no lock counted at the old check beat and ``-busy`` frame 3's codeword dropped. Each then fails, as it must (checked at M = 16).

Corner cases by order and rate
==============================

The table gives the tests that run each error path and corner case of the
requirements at each PPM order and rate. A name stands for its target
``test-top-<name>``, ``faults`` for ``test-top-faults-<M>-<rate>``, and
``mix`` for the random mix, which changes M and rate with codewords in flight
and holds the write data channel for up to 8,000 cycles at every order but
injects no error. Sync does not depend on
the rate, because the frame period of an order is the same at both rates, so
the sync rows name the order only.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - case
     - M = 16
     - M = 32
     - M = 64
     - M = 128
   * - CRC pass at iteration 1
     - 1/2: ``errors``, ``smoke``; 2/3: ``modes-slot-16``, ``faults``
     - both: ``modes-slot-32``, ``faults``
     - both: ``modes-slot-64``, ``faults``
     - both: ``modes-slot-128``, ``faults``; 2/3: ``errors-128``
   * - iteration limit reached, failed
     - 1/2: ``decode``, ``errors``; 2/3: ``modes-slot-16``, ``faults``
     - both: ``modes-slot-32``, ``faults``
     - both: ``modes-slot-64``, ``faults``
     - both: ``modes-slot-128``, ``faults``
   * - double-bit error in the extrinsic memory mid-iteration
     - 1/2: ``errors``, ``ecc``, ``cancel``, ``fault-mix-16-128``; 2/3: ``faults``
     - 1/2: ``ecc-32``, ``faults``; 2/3: ``faults``, ``fault-change-64-32``
     - 1/2: ``ecc-64``, ``faults``; 2/3: ``faults``, ``fault-mix``
     - 1/2: ``ecc-128``, ``faults``; 2/3: ``errors-128``, ``faults``, ``fault-change``
   * - double-bit error in the channel store
     - 1/2: ``ecc``, ``fault-mix-16-128``; 2/3: ``faults``
     - 1/2: ``ecc-32``, ``faults``; 2/3: ``faults``
     - 1/2: ``ecc-64``, ``faults``; 2/3: ``faults``, ``fault-mix``
     - 1/2: ``ecc-128``, ``faults``; 2/3: ``faults``
   * - symbol with more than NZ_MAX firing slots
     - 1/2: ``overflow``, ``errors``, ``overflow-nz2``, ``-nz8``, ``fault-mix``; 2/3: ``faults``
     - 1/2: ``overflow-m32``, ``faults``; 2/3: ``faults``
     - both: ``faults``
     - 1/2: ``overflow-m128``, ``faults``; 2/3: ``errors-128``, ``faults``, ``fault-mix-16-128``
   * - all-erased codeword, run to the limit
     - 1/2: ``errors``, ``erasure``, ``ecc``; 2/3: ``faults``
     - 1/2: ``ecc-32``, ``faults``; 2/3: ``faults``
     - both: ``faults``
     - 1/2: ``ecc-128``, ``faults``; 2/3: ``errors-128-sync``, ``faults``, ``erased-limit-128`` (limit 16)
   * - marker hit by an erasure burst, lock held
     - ``errors``, ``sync-burst``, ``faults``
     - ``faults``, ``sync-loss-m32``
     - ``faults``, ``sync-loss-m64``
     - ``errors-128-sync``, ``sync-loss``, ``faults``
   * - LOSS_COUNT misses, lock lost and regained
     - ``sync-burst``
     - ``sync-loss-m32``
     - ``sync-loss-m64``
     - ``sync-loss``
   * - write data channel held while the next codewords arrive
     - 1/2: ``axi-stall``, ``loopback-stall``, ``fault-mix``; ``mix``
     - ``mix``
     - 2/3: ``fault-mix``; ``mix``
     - 2/3: ``errors-128-stall``, ``fault-mix-16-128``; ``mix``
   * - M or rate change with codewords in flight
     - ``jobs``, ``jobs-abort``, ``jobs-gap``, ``fault-mix``, ``fault-mix-16-128``, ``fault-change``, ``mix``
     - ``jobs-64``, ``jobs-flush``, ``drop-order``, ``fault-change-64-32``, ``modes-slot-32``, ``mix``
     - ``jobs-64``, ``jobs-flush``, ``drop-order``, ``fault-mix``, ``fault-change-64-32``, ``modes-slot-64``, ``mix``
     - ``jobs``, ``jobs-abort``, ``jobs-gap``, ``fault-mix-16-128``, ``fault-change``, ``modes-slot-128``, ``mix``

No test drops codewords for a held write channel at M = 32 or 64. There the
write channel is held only in ``mix`` and ``fault-mix``, whose input is paced
so that nothing is dropped. ``fault-mix`` holds the channel at M = 64 rate 2/3
and ``fault-mix-16-128`` at M = 16 and 128, each across one order change.

Interface rules without a top-level test
****************************************

The rules of the interface specification below are checked by no top-level
test. Where a unit testbench checks one, it is named.

* ``IRQ_STATUS.WDOG_STUCK`` and its hold while the condition lasts, which
  needs a SISO that never acknowledges a cancel (iteration controller and
  register testbenches).
* Counter saturation (register testbench, with the counters forced near the
  top).
* ``SYNC_ACQ`` and ``SYNC_LOCK`` written while a marker is checked
  (front-end testbench).
* A watchdog expiry or an abort one or two cycles after the end of an outer
  pass, and one after the end of an inner pass (iteration controller
  testbench for the outer pass).
* Two codewords in flight checked against one ``WDOG_CYCLES`` write, each
  counted from its own binding. ``test-top-wdog-write`` checks the count from
  the binding on one codeword at a time.

A user beat and a write response in the first cycle after the hard reset
cannot occur. ``ENC_CTRL.ENABLE`` resets to 0, so ``o_data_tready`` is low
then, and the hard reset clears the count of owed responses, so no burst is
outstanding.

Extrinsic comparison
********************

Every top-level test also compares each extrinsic that the SISOs write into
the extrinsic memory with the C model's fixed-point decoder, in every
half-iteration. The checker ``apz_ext_check`` is bound into ``apz_scppm`` and
watches unit ports only: the beats and codeword events that the ingest
forwards, the pass starts, cancels and completions between the iteration
controller and the two SISOs, the write ports and injection arm of
``apz_ileave`` and the ECC error outputs of the two memories.

The checker records the beats that the ingest forwards for each codeword, and
the commit gives them the codeword's descriptor. At the codeword's first inner
pass the model builds a decoder from those beats, placed behind an empty
marker, with ``SCALE`` and ``ERASE`` from the descriptor. The model thus
decodes exactly the codeword that entered the decoder, also after a slip, a
provisional lock, a loopback switch or an erasure burst. The pass number
follows from the starts of the sequence number at ``o_in_start`` and
``o_out_start`` (odd passes inner, even passes outer), and the slot from the
codeword's first inner start. At each pass start the model runs the passes it
has not run yet and returns all 15,120 extrinsics of the pass at once, so a
write costs one table look-up per lane. An inner write of lane ``n`` is
compared at position ``m * sym + n mod m`` with the symbol of its segment, and
an outer write at its position, as in the decoder-core testbench.

A test fails on any of the following:

* a written extrinsic that differs from the model;
* a write outside a pass, to a slot other than the codeword's, or past the
  codeword;
* a completed pass that does not write every position exactly once, or a
  position written twice in any pass;
* a pass of a codeword whose expected values are unknown, which is a codeword
  that the ingest did not commit under that sequence number or whose beats do
  not make a whole codeword at its M;
* a run that compares no extrinsic while the model decodes codewords for the
  test's own checks.

A pass cancelled by an abort, the watchdog or an ECC stop, or cut short by a
datapath reset, writes only part of its positions. Those are compared, and
the rest are not required.

Every test prints the line ``extrinsics: N compared in I inner and O outer
passes (C cut short) of K codewords, P passes and W writes of X codewords left
out`` before its result, and one line for each cause of the passes left out,
so that a pass that is not compared always shows in the log. A pass cut short
by a datapath reset counts among the C passes but not among the inner and
outer passes, because its end is never signalled. A pass still running when
the test ends is named in a line of its own.

A double flip leaves its codeword out of the comparison, because the SISO then
works from a value that the SECDED code reports as wrong, for which the model
has no counterpart. The checker prints each such codeword with its sequence
number and pass. Corrected single-bit errors in either memory leave the
codeword in the comparison.

In the extrinsic memory the codeword is found from the injection itself, not
from the error flag. The checker follows the arm pulse into ``apz_ileave``
and leaves out the codeword of the next write from that write on, so no write
that could derive from the flipped entry is compared, however late the error
is flagged. When an inner and an outer write come in that cycle, both
codewords are left out, because the interface specification does not say
which side takes the flip. An extrinsic-memory double-bit error flagged for a
codeword that no armed write hit fails the test. Errors during a codeword's
first inner pass are ignored, as the iteration controller ignores them,
because that pass does not use the memory's contents.

The flipped row of the channel store cannot be placed from these ports, so
that codeword is left out from the cycle of the flag. A mismatch is therefore
held until the end of its pass and reported only if no channel-store flag for
the codeword came by then, which covers writes that derive from the row
before the flag. A flag that comes only after the pass that read the row
leaves the mismatches of that pass reported.

Note that the checker takes the codeword from the ingest's output and not from
the frame that the test sent. That the ingest forwards the sent frame is
checked by the records, whose decisions are compared with the model's decode
of the sent frame, and by the front-end testbench.

The following codewords are left out in the suite, each from the pass that
wrote the flipped entry (extrinsic memory) or read the flipped row (channel
store).

.. list-table::
   :header-rows: 1
   :widths: 30 20 15 35

   * - target
     - codeword
     - from pass
     - cause
   * - ``test-top-ecc``, ``test-top-ecc-128``
     - SEQ 2
     - 1
     - double flip armed into the channel store
   * - ``test-top-ecc``, ``test-top-ecc-128``
     - SEQ 8
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-errors``
     - SEQ 1
     - 2
     - double flip armed into the extrinsic memory
   * - ``test-top-errors-128``
     - SEQ 1
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-cancel``
     - SEQ 9
     - 2
     - double flip armed into the extrinsic memory
   * - ``test-top-faults-16-23``, ``-32-12``, ``-32-23``
     - SEQ 1
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-faults-64-12``, ``-64-23``, ``-128-12``, ``-128-23``
     - SEQ 1
     - 4
     - double flip armed into the extrinsic memory
   * - ``test-top-faults-*`` (all seven)
     - SEQ 3
     - 1
     - double flip armed into the channel store
   * - ``test-top-fault-mix``
     - SEQ 1
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-fault-mix-16-128``
     - SEQ 1
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-fault-mix``, ``-16-128``
     - SEQ 2
     - 1
     - double flip armed into the channel store
   * - ``test-top-ecc-32``, ``-ecc-64``
     - SEQ 2
     - 1
     - double flip armed into the channel store
   * - ``test-top-ecc-32``, ``-ecc-64``
     - SEQ 8
     - 3
     - double flip armed into the extrinsic memory
   * - ``test-top-fault-change``, ``-64-32``
     - SEQ 2
     - 2
     - double flip armed into the extrinsic memory
   * - ``test-top-fault-change``, ``-64-32``
     - SEQ 4
     - 1
     - double flip armed into the channel store
   * - ``test-top-inj-own``
     - SEQ 3
     - 2
     - double flip armed into the extrinsic memory

The table below gives the extrinsics that each top-level target of ``make
test`` compares, with the passes whose writes were compared and the passes cut
short by a cancel or a reset, counted as above. A target with several runs
gives one number for each run. The encoder tests decode no codeword. The
counts follow from the fixed seeds and do not change from run to run.

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - target
     - extrinsics compared
     - passes (inner, outer)
     - passes cut short
   * - ``test-top-overflow``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-overflow-m32``
     - 362,880
     - 12, 12
     - 0
   * - ``test-top-erasure``
     - 604,800
     - 20, 20
     - 0
   * - ``test-top-sync-burst``
     - 483,840
     - 16, 16
     - 0
   * - ``test-top-encoder``
     - 0
     - 0, 0
     - 0
   * - ``test-top-encoder-modes``
     - 0
     - 0, 0
     - 0
   * - ``test-top-overflow-nz2``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-overflow-nz8``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-errors-128``
     - 121,541
     - 4, 4
     - 0
   * - ``test-top-errors-128-sync``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-errors-128-stall``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-jobs``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-jobs-64``
     - 393,120
     - 13, 13
     - 0
   * - ``test-top-jobs-abort``
     - 357,520
     - 12, 12
     - 1
   * - ``test-top-jobs-flush``
     - 393,120
     - 13, 13
     - 0
   * - ``test-top-abort-decoded``
     - 196,096 + 196,144
     - 7, 6 + 7, 6
     - 1 + 1
   * - ``test-top-mix-loopback-31``
     - 708,192
     - 23, 22
     - 2
   * - ``test-top-mix-loopback-32``
     - 997,920
     - 33, 33
     - 0
   * - ``test-top-mix-loopback-33``
     - 1,054,406
     - 34, 34
     - 2
   * - ``test-top-mix-slot-31``
     - 1,179,360
     - 39, 39
     - 0
   * - ``test-top-mix-slot-32``
     - 1,098,380
     - 36, 36
     - 1
   * - ``test-top-slip-m16``
     - 544,320
     - 18, 18
     - 0
   * - ``test-top-slip-m128-early``
     - 332,640
     - 11, 11
     - 0
   * - ``test-top-slip-m128-late``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-loopback-switch``
     - 362,880
     - 12, 12
     - 0
   * - ``test-top-lock-time-m32``
     - 362,880
     - 12, 12
     - 0
   * - ``test-top-lock-time-m64``
     - 362,880
     - 12, 12
     - 0
   * - ``test-top-lock-time-m128``
     - 272,160
     - 9, 9
     - 0
   * - ``test-top-sync-loss``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-smoke``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-decode``
     - 876,960
     - 29, 29
     - 0
   * - ``test-top-axi-stall``
     - 604,800
     - 20, 20
     - 0
   * - ``test-top-resets``
     - 555,472
     - 18, 18
     - 1
   * - ``test-top-errors``
     - 354,672
     - 12, 11
     - 0
   * - ``test-top-lock-time``
     - 846,720
     - 28, 28
     - 0
   * - ``test-top-throughput``
     - 1,935,360
     - 64, 64
     - 0
   * - ``test-top-loopback``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-cancel``
     - 423,568
     - 15, 14
     - 2
   * - ``test-top-axi-err``
     - 272,160
     - 9, 9
     - 0
   * - ``test-top-bresp-timeout``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-ring-full``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-irq``
     - 211,680
     - 7, 7
     - 0
   * - ``test-top-loopback-stall``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-cancel-128``
     - 243,880
     - 9, 8
     - 1
   * - ``test-top-modes-slot-16``
     - 272,160
     - 9, 9
     - 0
   * - ``test-top-modes-slot-32``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-modes-slot-64``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-modes-slot-128``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-modes-loopback-16``
     - 151,200
     - 5, 5
     - 0
   * - ``test-top-modes-loopback-32``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-modes-loopback-64``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-modes-loopback-128``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-init``
     - 90,720 + 90,720 + 90,720 + 90,720 + 90,720 + 90,720
     - 3, 3 + 3, 3 + 3, 3 + 3, 3 + 3, 3 + 3, 3
     - 0 + 0 + 0 + 0 + 0 + 0
   * - ``test-top-params-low``
     - 544,320
     - 18, 18
     - 0
   * - ``test-top-params-high``
     - 544,320
     - 18, 18
     - 0
   * - ``test-top-reset``
     - 786,192
     - 26, 25
     - 2
   * - ``test-top-first-cw``
     - 1,710,176
     - 57, 56
     - 1
   * - ``test-top-cancel-late``
     - 674,784
     - 24, 22
     - 3
   * - ``test-top-soft-reset``
     - 1,472,768 + 1,468,144 + 1,468,128
     - 50, 46 + 50, 46 + 50, 46
     - 4 + 4 + 4
   * - ``test-top-ecc``
     - 558,064
     - 18, 18
     - 0
   * - ``test-top-ecc-128``
     - 561,981
     - 18, 18
     - 0
   * - ``test-top-cancel-late-128``
     - 916,783
     - 33, 30
     - 3
   * - ``test-top-enable-pause``
     - 181,440
     - 6, 6
     - 0
   * - ``test-top-late-error``
     - 1,134,240
     - 38, 37
     - 1
   * - ``test-top-inj-arm``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-soft-stuck``
     - 846,720
     - 28, 28
     - 0
   * - ``test-top-loss-zero``
     - 151,200
     - 5, 5
     - 0
   * - ``test-top-faults-16-23``
     - 365,480
     - 12, 11
     - 0
   * - ``test-top-faults-32-12``
     - 366,766
     - 12, 11
     - 0
   * - ``test-top-faults-32-23``
     - 363,502
     - 12, 11
     - 0
   * - ``test-top-faults-64-12``
     - 368,322
     - 12, 12
     - 0
   * - ``test-top-faults-64-23``
     - 366,432
     - 12, 12
     - 0
   * - ``test-top-faults-128-12``
     - 370,972
     - 12, 12
     - 0
   * - ``test-top-faults-128-23``
     - 369,873
     - 12, 12
     - 0
   * - ``test-top-sync-loss-m32``
     - 302,400
     - 10, 10
     - 0
   * - ``test-top-sync-loss-m64``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-fault-mix``
     - 155,844
     - 5, 5
     - 0
   * - ``test-top-fault-mix-16-128``
     - 156,848
     - 5, 4
     - 0
   * - ``test-top-erased-limit-128``
     - 1,542,240
     - 51, 51
     - 0
   * - ``test-top-ecc-32``
     - 558,100
     - 18, 18
     - 0
   * - ``test-top-ecc-64``
     - 559,326
     - 18, 18
     - 0
   * - ``test-top-fault-change``
     - 554,806
     - 18, 18
     - 0
   * - ``test-top-fault-change-64-32``
     - 131,152
     - 4, 3
     - 0
   * - ``test-top-enable-commit``
     - 332,640
     - 11, 11
     - 0
   * - ``test-top-collide-jobs``
     - 453,600
     - 16, 15
     - 1
   * - ``test-top-collide-soft``
     - 302,400
     - 10, 10
     - 2
   * - ``test-top-collide-inj``
     - 181,440
     - 6, 6
     - 0
   * - ``test-top-collide-ring``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-sync-reset``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-inj-own``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-busy-fill``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-resp-drain``
     - 423,360
     - 14, 14
     - 0
   * - ``test-top-ring-move``
     - 241,920
     - 8, 8
     - 0
   * - ``test-top-burst-limit``
     - 181,440
     - 6, 6
     - 0
   * - ``test-top-drop-order``
     - 695,520
     - 23, 23
     - 0
   * - ``test-top-enc-soft``
     - 0
     - 0, 0
     - 0
   * - ``test-top-jobs-gap``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-mix-loopback-100``
     - 846,720
     - 28, 28
     - 0
   * - ``test-top-mix-loopback-101``
     - 1,152,352
     - 38, 37
     - 3
   * - ``test-top-mix-loopback-103``
     - 1,134,735
     - 37, 37
     - 2
   * - ``test-top-mix-loopback-104``
     - 564,544
     - 19, 18
     - 1
   * - ``test-top-mix-loopback-107``
     - 1,423,440
     - 47, 45
     - 4
   * - ``test-top-mix-loopback-109``
     - 724,876
     - 24, 23
     - 2
   * - ``test-top-mix-loopback-110``
     - 983,904
     - 33, 32
     - 1
   * - ``test-top-mix-loopback-111``
     - 1,101,363
     - 36, 34
     - 4
   * - ``test-top-mix-loopback-114``
     - 1,165,488
     - 39, 38
     - 1
   * - ``test-top-mix-loopback-115``
     - 574,560
     - 19, 19
     - 0
   * - ``test-top-mix-loopback-119``
     - 1,073,232
     - 36, 34
     - 2
   * - ``test-top-mix-loopback-120``
     - 479,168
     - 16, 15
     - 1
   * - ``test-top-mix-loopback-121``
     - 904,900
     - 29, 29
     - 2
   * - ``test-top-mix-loopback-122``
     - 695,520
     - 23, 23
     - 0
   * - ``test-top-mix-loopback-126``
     - 1,222,614
     - 40, 40
     - 1
   * - ``test-top-mix-loopback-127``
     - 538,440
     - 18, 17
     - 1
   * - ``test-top-mix-loopback-131``
     - 1,330,063
     - 44, 43
     - 2
   * - ``test-top-mix-loopback-132``
     - 940,932
     - 31, 31
     - 1
   * - ``test-top-mix-loopback-133``
     - 1,847,264
     - 62, 59
     - 5
   * - ``test-top-mix-loopback-134``
     - 1,062,984
     - 35, 34
     - 3
   * - ``test-top-mix-loopback-135``
     - 818,154
     - 27, 26
     - 2
   * - ``test-top-mix-loopback-137``
     - 1,614,176
     - 53, 52
     - 3
   * - ``test-top-mix-slot-100``
     - 1,330,560
     - 44, 44
     - 0
   * - ``test-top-mix-slot-101``
     - 1,028,160
     - 34, 34
     - 0
   * - ``test-top-mix-slot-103``
     - 1,134,072
     - 38, 37
     - 1
   * - ``test-top-mix-slot-104``
     - 1,343,370
     - 44, 44
     - 2
   * - ``test-top-mix-slot-107``
     - 1,473,600
     - 48, 48
     - 3
   * - ``test-top-mix-slot-109``
     - 1,234,064
     - 41, 40
     - 2
   * - ``test-top-mix-slot-110``
     - 1,769,832
     - 59, 58
     - 1
   * - ``test-top-mix-slot-111``
     - 1,308,230
     - 43, 43
     - 1
   * - ``test-top-mix-slot-114``
     - 1,379,848
     - 46, 44
     - 2
   * - ``test-top-mix-slot-115``
     - 1,310,504
     - 44, 42
     - 2
   * - ``test-top-mix-slot-119``
     - 1,149,120
     - 38, 38
     - 0
   * - ``test-top-mix-slot-120``
     - 1,158,409
     - 38, 38
     - 1
   * - ``test-top-mix-slot-121``
     - 1,174,736
     - 39, 38
     - 1
   * - ``test-top-mix-slot-122``
     - 1,349,056
     - 45, 44
     - 1
   * - ``test-top-mix-slot-126``
     - 1,391,040
     - 46, 46
     - 0
   * - ``test-top-mix-slot-127``
     - 1,088,640
     - 36, 36
     - 0
   * - ``test-top-mix-slot-131``
     - 1,461,761
     - 48, 48
     - 1
   * - ``test-top-mix-slot-132``
     - 1,212,932
     - 40, 39
     - 2
   * - ``test-top-mix-slot-133``
     - 1,058,400
     - 35, 35
     - 0
   * - ``test-top-mix-slot-134``
     - 1,179,360
     - 39, 39
     - 1
   * - ``test-top-mix-slot-135``
     - 1,058,400
     - 35, 35
     - 0
   * - ``test-top-mix-slot-137``
     - 1,300,320
     - 43, 43
     - 0
   * - ``test-top-mix-slot-33``
     - 1,391,040
     - 46, 46
     - 0
   * - ``test-top-abort-behind``
     - 635,040
     - 21, 21
     - 0
   * - ``test-top-abort-other``
     - 604,800
     - 20, 20
     - 0
   * - ``test-top-abort-twice``
     - 604,800
     - 20, 20
     - 0
   * - ``test-top-abort-end``
     - 604,800
     - 21, 19
     - 3
   * - ``test-top-abort-soft``
     - 1,258,320
     - 42, 41
     - 2
   * - ``test-top-bresp-write``
     - 90,720
     - 3, 3
     - 0
   * - ``test-top-enable-set``
     - 362,880
     - 12, 12
     - 0
   * - ``test-top-inj-release``
     - 181,440
     - 6, 6
     - 0
   * - ``test-top-loopback-commit``
     - 423,360
     - 14, 14
     - 0
   * - ``test-top-flush-provisional``
     - 332,640
     - 11, 11
     - 0
   * - ``test-top-ring-first``
     - 272,160
     - 9, 9
     - 0
   * - ``test-top-wdog-end``
     - 604,800
     - 21, 19
     - 3
   * - ``test-top-wdog-write``
     - 423,360
     - 14, 14
     - 1
   * - ``test-top-wdog-zero``
     - 362,880
     - 12, 12
     - 0


Results
*******

The table below lists every top-level target of ``make test`` with its result
in the run of ``.ci/run`` on a fresh clone before
``test-top-flush-provisional`` joined the suite, the number of checks that
passed (one number for each run of a target with several runs) and the
simulation time in seconds, without the build.

.. list-table::
   :header-rows: 1

   * - target
     - result
     - checks
     - time (s)
   * - ``test-top-overflow``
     - passes
     - 119
     - 3
   * - ``test-top-overflow-m32``
     - passes
     - 119
     - 5
   * - ``test-top-erasure``
     - passes
     - 143
     - 3
   * - ``test-top-sync-burst``
     - passes
     - 9,911
     - 6
   * - ``test-top-encoder``
     - passes
     - 70
     - 7
   * - ``test-top-encoder-modes``
     - passes
     - 34
     - 8
   * - ``test-top-overflow-nz2``
     - passes
     - 122
     - 3
   * - ``test-top-overflow-nz8``
     - passes
     - 119
     - 5
   * - ``test-top-drop-order``
     - passes
     - 1,167
     - 13
   * - ``test-top-jobs-gap``
     - passes
     - 377
     - 7
   * - ``test-top-errors-128``
     - passes
     - 119
     - 8
   * - ``test-top-errors-128-sync``
     - passes
     - 134
     - 11
   * - ``test-top-errors-128-stall``
     - passes
     - 1,250
     - 17
   * - ``test-top-jobs``
     - passes
     - 376
     - 6
   * - ``test-top-jobs-64``
     - passes
     - 838
     - 7
   * - ``test-top-jobs-abort``
     - passes
     - 361
     - 6
   * - ``test-top-jobs-flush``
     - passes
     - 842
     - 7
   * - ``test-top-abort-decoded``
     - passes
     - 373, 301
     - 6
   * - ``test-top-mix-loopback-31``
     - passes
     - 4,243
     - 18
   * - ``test-top-mix-loopback-32``
     - passes
     - 7,792
     - 19
   * - ``test-top-mix-loopback-33``
     - passes
     - 5,490
     - 20
   * - ``test-top-mix-loopback-100``
     - passes
     - 4,219
     - 19
   * - ``test-top-mix-loopback-101``
     - passes
     - 8,807
     - 22
   * - ``test-top-mix-loopback-103``
     - passes
     - 4,056
     - 21
   * - ``test-top-mix-loopback-104``
     - passes
     - 5,626
     - 18
   * - ``test-top-mix-loopback-107``
     - passes
     - 5,203
     - 18
   * - ``test-top-mix-loopback-109``
     - passes
     - 3,930
     - 21
   * - ``test-top-mix-loopback-110``
     - passes
     - 4,706
     - 21
   * - ``test-top-mix-loopback-111``
     - passes
     - 4,929
     - 20
   * - ``test-top-mix-loopback-114``
     - passes
     - 4,040
     - 19
   * - ``test-top-mix-loopback-115``
     - passes
     - 11,495
     - 18
   * - ``test-top-mix-loopback-119``
     - passes
     - 9,549
     - 20
   * - ``test-top-mix-loopback-120``
     - passes
     - 5,589
     - 16
   * - ``test-top-mix-loopback-121``
     - passes
     - 5,412
     - 19
   * - ``test-top-mix-loopback-122``
     - passes
     - 7,036
     - 20
   * - ``test-top-mix-loopback-126``
     - passes
     - 7,398
     - 22
   * - ``test-top-mix-loopback-127``
     - passes
     - 5,635
     - 17
   * - ``test-top-mix-loopback-131``
     - passes
     - 8,366
     - 20
   * - ``test-top-mix-loopback-132``
     - passes
     - 7,339
     - 20
   * - ``test-top-mix-loopback-133``
     - passes
     - 4,992
     - 19
   * - ``test-top-mix-loopback-134``
     - passes
     - 5,790
     - 22
   * - ``test-top-mix-loopback-135``
     - passes
     - 7,323
     - 20
   * - ``test-top-mix-loopback-137``
     - passes
     - 8,085
     - 21
   * - ``test-top-mix-slot-31``
     - passes
     - 6,408
     - 20
   * - ``test-top-mix-slot-32``
     - passes
     - 6,965
     - 22
   * - ``test-top-mix-slot-33``
     - passes
     - 7,658
     - 23
   * - ``test-top-mix-slot-100``
     - passes
     - 8,490
     - 26
   * - ``test-top-mix-slot-101``
     - passes
     - 7,374
     - 22
   * - ``test-top-mix-slot-103``
     - passes
     - 8,030
     - 25
   * - ``test-top-mix-slot-104``
     - passes
     - 7,472
     - 23
   * - ``test-top-mix-slot-107``
     - passes
     - 7,743
     - 25
   * - ``test-top-mix-slot-109``
     - passes
     - 6,642
     - 21
   * - ``test-top-mix-slot-110``
     - passes
     - 8,476
     - 27
   * - ``test-top-mix-slot-111``
     - passes
     - 8,819
     - 26
   * - ``test-top-mix-slot-114``
     - passes
     - 6,942
     - 23
   * - ``test-top-mix-slot-115``
     - passes
     - 7,709
     - 24
   * - ``test-top-mix-slot-119``
     - passes
     - 6,603
     - 21
   * - ``test-top-mix-slot-120``
     - passes
     - 7,836
     - 25
   * - ``test-top-mix-slot-121``
     - passes
     - 7,593
     - 22
   * - ``test-top-mix-slot-122``
     - passes
     - 7,253
     - 22
   * - ``test-top-mix-slot-126``
     - passes
     - 8,258
     - 24
   * - ``test-top-mix-slot-127``
     - passes
     - 7,270
     - 20
   * - ``test-top-mix-slot-131``
     - passes
     - 9,245
     - 29
   * - ``test-top-mix-slot-132``
     - passes
     - 7,745
     - 23
   * - ``test-top-mix-slot-133``
     - passes
     - 6,417
     - 20
   * - ``test-top-mix-slot-134``
     - passes
     - 7,328
     - 24
   * - ``test-top-mix-slot-135``
     - passes
     - 7,588
     - 22
   * - ``test-top-mix-slot-137``
     - passes
     - 7,340
     - 22
   * - ``test-top-slip-m16``
     - passes
     - 6,694
     - 5
   * - ``test-top-slip-m128-early``
     - passes
     - 14,922
     - 14
   * - ``test-top-slip-m128-late``
     - passes
     - 14,934
     - 14
   * - ``test-top-loopback-switch``
     - passes
     - 1,860
     - 7
   * - ``test-top-lock-time-m32``
     - passes
     - 913
     - 11
   * - ``test-top-lock-time-m64``
     - passes
     - 1,249
     - 20
   * - ``test-top-lock-time-m128``
     - passes
     - 1,461
     - 22
   * - ``test-top-sync-loss``
     - passes
     - 29,247
     - 19
   * - ``test-top-smoke``
     - passes
     - 86
     - 2
   * - ``test-top-decode``
     - passes
     - 390
     - 5
   * - ``test-top-axi-stall``
     - passes
     - 1,272
     - 15
   * - ``test-top-resets``
     - passes
     - 1,143
     - 10
   * - ``test-top-errors``
     - passes
     - 191
     - 4
   * - ``test-top-lock-time``
     - passes
     - 1,063
     - 11
   * - ``test-top-throughput``
     - passes
     - 783
     - 9
   * - ``test-top-loopback``
     - passes
     - 497
     - 3
   * - ``test-top-cancel``
     - passes
     - 547
     - 6
   * - ``test-top-axi-err``
     - passes
     - 533
     - 6
   * - ``test-top-bresp-timeout``
     - passes
     - 367
     - 5
   * - ``test-top-ring-full``
     - passes
     - 289
     - 6
   * - ``test-top-irq``
     - passes
     - 313
     - 3
   * - ``test-top-loopback-stall``
     - passes
     - 604
     - 7
   * - ``test-top-cancel-128``
     - passes
     - 394
     - 6
   * - ``test-top-modes-slot-16``
     - passes
     - 501
     - 3
   * - ``test-top-modes-slot-32``
     - passes
     - 913
     - 8
   * - ``test-top-modes-slot-64``
     - passes
     - 1,381
     - 13
   * - ``test-top-modes-slot-128``
     - passes
     - 2,216
     - 21
   * - ``test-top-modes-loopback-16``
     - passes
     - 565
     - 3
   * - ``test-top-modes-loopback-32``
     - passes
     - 943
     - 7
   * - ``test-top-modes-loopback-64``
     - passes
     - 1,276
     - 11
   * - ``test-top-modes-loopback-128``
     - passes
     - 1,879
     - 16
   * - ``test-top-init``
     - passes
     - 86, 86, 86, 86, 86, 86
     - 9
   * - ``test-top-params-low``
     - passes
     - 752
     - 6
   * - ``test-top-params-high``
     - passes
     - 655
     - 9
   * - ``test-top-reset``
     - passes
     - 840
     - 7
   * - ``test-top-first-cw``
     - passes
     - 1,427
     - 13
   * - ``test-top-cancel-late``
     - passes
     - 995
     - 5
   * - ``test-top-soft-reset``
     - passes
     - 2,990, 3,022, 3,024
     - 30
   * - ``test-top-ecc``
     - passes
     - 1,257
     - 5
   * - ``test-top-ecc-128``
     - passes
     - 1,844
     - 21
   * - ``test-top-cancel-late-128``
     - passes
     - 3,584
     - 26
   * - ``test-top-faults-16-23``
     - passes
     - 491
     - 5
   * - ``test-top-faults-32-12``
     - passes
     - 578
     - 8
   * - ``test-top-faults-32-23``
     - passes
     - 599
     - 8
   * - ``test-top-faults-64-12``
     - passes
     - 762
     - 12
   * - ``test-top-faults-64-23``
     - passes
     - 787
     - 12
   * - ``test-top-faults-128-12``
     - passes
     - 1,121
     - 19
   * - ``test-top-faults-128-23``
     - passes
     - 1,141
     - 20
   * - ``test-top-sync-loss-m32``
     - passes
     - 10,462
     - 6
   * - ``test-top-sync-loss-m64``
     - passes
     - 17,192
     - 12
   * - ``test-top-fault-mix``
     - passes
     - 465
     - 6
   * - ``test-top-fault-mix-16-128``
     - passes
     - 667
     - 10
   * - ``test-top-erased-limit-128``
     - passes
     - 3,917
     - 28
   * - ``test-top-ecc-32``
     - passes
     - 1,630
     - 9
   * - ``test-top-ecc-64``
     - passes
     - 1,705
     - 14
   * - ``test-top-fault-change``
     - passes
     - 476
     - 7
   * - ``test-top-fault-change-64-32``
     - passes
     - 638
     - 7
   * - ``test-top-busy-fill``
     - passes
     - 5,257
     - 1
   * - ``test-top-enable-commit``
     - passes
     - 458
     - 6
   * - ``test-top-enable-pause``
     - passes
     - 451
     - 5
   * - ``test-top-enc-soft``
     - passes
     - 48
     - 2
   * - ``test-top-inj-arm``
     - passes
     - 615
     - 5
   * - ``test-top-inj-own``
     - passes
     - 245
     - 3
   * - ``test-top-late-error``
     - passes
     - 875
     - 7
   * - ``test-top-loss-zero``
     - passes
     - 4,180
     - 3
   * - ``test-top-resp-drain``
     - passes
     - 732
     - 7
   * - ``test-top-ring-move``
     - passes
     - 410
     - 4
   * - ``test-top-soft-stuck``
     - passes
     - 401
     - 6
   * - ``test-top-sync-reset``
     - passes
     - 198
     - 2
   * - ``test-top-abort-behind``
     - passes
     - 970
     - 6
   * - ``test-top-abort-other``
     - passes
     - 784
     - 5
   * - ``test-top-abort-twice``
     - passes
     - 801
     - 5
   * - ``test-top-burst-limit``
     - passes
     - 649
     - 4
   * - ``test-top-collide-inj``
     - passes
     - 358
     - 3
   * - ``test-top-collide-jobs``
     - passes
     - 609
     - 8
   * - ``test-top-collide-ring``
     - passes
     - 109
     - 4
   * - ``test-top-collide-soft``
     - passes
     - 519
     - 6
   * - ``test-top-abort-end``
     - passes
     - 350
     - 10
   * - ``test-top-abort-soft``
     - passes
     - 952
     - 10
   * - ``test-top-bresp-write``
     - passes
     - 92
     - 2
   * - ``test-top-enable-set``
     - passes
     - 473
     - 7
   * - ``test-top-inj-release``
     - passes
     - 358
     - 4
   * - ``test-top-loopback-commit``
     - passes
     - 822
     - 9
   * - ``test-top-ring-first``
     - passes
     - 284
     - 6
   * - ``test-top-wdog-end``
     - passes
     - 368
     - 10
   * - ``test-top-wdog-write``
     - passes
     - 252
     - 7
   * - ``test-top-wdog-zero``
     - passes
     - 203
     - 5

``test-top-flush-provisional`` joined the suite after that run. Run alone
(``make test-top-flush-provisional``) it passes with 637 checks in 10 s. The
six ``test-top-relock-busy`` runs joined the suite later still, and each passes
alone in 10 to 13 s. The two ``test-top-relock-ring-full`` runs joined after
them, and each passes alone in about 30 s. The expectations of
``test-top-relock-two-slips`` were then revised to the interface specification
(Ring), and ``test-top-record-limit`` and ``test-top-record-limit-lost`` joined
the suite. Run four at a time on a loaded machine, the three took 311, 307 and
313 s. The runs ``test-top-verify-slip-*``, ``-acquire-slip-*``,
``-verify-miss-*``, ``-falsehit-*``, ``-revert-busy``, ``-early-*`` and
``-discard-*`` joined later. Their results are in the tables of their tests
above, and every one passed in the last run of ``.ci/run`` (291 tests). The
random mix has also made a third soft reset on some seeds since that run, so
the checks and times of its runs above predate it (Random mix on further
seeds).

The faults, fault-mix, fault-change, erased-limit and sync-loss tests also
passed on seeds 12, 13 and 14 (``+seed=`` and ``+verilator+seed+`` set alike)
with their own make targets, and these seeds are not in the suite.

``test-top-mix-slot-31`` compares 1,179,360 extrinsics in 39 passes of each
SISO. Paced, the first frame of the M = 16 rate 2/3 job waits for the records
of the codewords before it, and the first soft reset comes with five frames
sent and all five reported. That job is at the head without a codeword, so it
ends at the reset, and it runs again at the end with two codewords. The second
soft reset comes once both frames of that copy have been sent and before
either has a record, so the copy runs again. The third comes once the first
frame of that second copy has been sent and before the ingest has taken it
whole, so both copies run again with two new frames each, and 15 codewords
are decoded. With the first two soft resets alone the run compared 997,920
extrinsics in 33 passes of 13 codewords, and with the first alone 1,028,160
in 34 passes of 13 codewords. Before the mix test ran
such a job again, the run compared
937,440 extrinsics in 31 passes of 11 codewords (the last run of ``.ci/run``)
and decoded no codeword at M = 16 and rate 2/3. Earlier still, before the mix
test gained its checks of interrupts, counters and resets and before the last
two fixes of the register block and the DMA, it compared 876,960 in 29
passes, and what moved the two passes was not established. The 1,118,880 in
37 passes recorded when the comparison was added came from the mix test
before it paced the slot input. Seven frames had then been sent by the reset,
one of them was lost, and the jobs from the M = 16 rate 2/3 one on were run
again at the end, so 14 codewords decoded. Each time the stimulus changed, not
the checker. In the present run every pass of every codeword that the decoder
took was compared, nothing was left out, and each codeword ran exactly the
model's iteration count.

Random mix on further seeds
***************************

``make mix-seeds`` runs the random mix on 40 further seeds on each input path,
outside CI. The seeds are 100 to 139 on both paths (``TOP_MIX_WIDE_SEEDS``).
Every run is a target of its own, ``test-top-mix-<path>-<seed>``, which passes
the seed to ``+seed=`` and ``+verilator+seed+`` as the CI runs do and leaves
its log in ``build/logs``. The 80 runs share the ``JOBS`` job slots, and the
slot-input runs start first because they take longer. Their coverage data are
written to ``build/mix-seeds`` and not to the suite's data, so ``make
coverage`` counts the suite's runs only. The target prints the seeds run,
passed and failed for each path, with the runs that made three soft resets
and those that reached a reset among the reruns of reruns, names the log of
every failing seed and fails when any seed fails or leaves no result.

A seed that fails here is added to ``TOP_MIX_SEEDS``, and so to CI on both
paths, once it passes. A seed that still fails on a path is added to the suite
as its own ``test-top-mix-<path>-<seed>`` target and listed as a known issue.

The last run of ``make JOBS=3 mix-seeds`` took 1,263 s with three runs at
once, beside other builds and test runs, on the RTL before the DMA cleanup that eqy proved equivalent,
which has the DMA's soft-reset change (Design review, R20). It was made with every check
that the test's row in `Tests`_ lists, with two or three soft resets a run,
the runs again of the jobs that each reset left undecoded and the check that
every order and rate and every job of the sequence has a record with data
among them. Every run passed with no extrinsic mismatch, and a run took 60 to
103 MB. In every run the second soft reset came with at least one frame sent
since the first reset and still without a record, and in 36 of the 40
loopback runs and 23 of the 40 slot-input runs it also left lost-to-reset
records. In every run it came after frames of the jobs that the first reset
left undecoded had been sent. A third soft reset came in 21 loopback runs and
18 slot-input runs, in each after frames of the jobs that the second reset
left undecoded had been sent and with at least one frame sent since the second
reset and still without a record. It left lost-to-reset records in 13 and 9
of them. The 50 runs of CI, rerun on the same RTL, all passed as well, and
their extrinsic counts are given in `Extrinsic comparison`_.
Write beats were first offered during a drain on four loopback seeds (103,
112, 115 and 135) and on no slot-input seed, so the cleared strobes are
checked in the mix on those four only.

A first run with the second soft reset failed on the loopback with seed 115
alone. Software read ``JOB_STATUS`` while the second reset drained for about
4,000 cycles behind a held write channel, and found the head job ended by the
reset before the testbench had noted that end as possible. The testbench now
accepts an end by the reset or by the count for the head job and the job
behind it from the soft-reset write until the reset completes, and the run
above was made after that change.

The second soft reset adds 14.8% to the simulated cycles and 6.1% to the
processor time of the 50 runs of CI, against the same seeds with the first
reset alone (19.2% and 11.2% more cycles through the loopback and on the slot
input).

.. list-table::
   :header-rows: 1

   * - path
     - seeds
     - passed
     - failed
     - three soft resets
     - time a run
     - cycles a run
   * - slot input
     - 40
     - 40
     - 0
     - 18
     - 35 to 76 s
     - 181,500 to 357,000
   * - loopback
     - 40
     - 40
     - 0
     - 21
     - 32 to 66 s
     - 149,500 to 302,000

An earlier run, made before the ingest dropped the unused correlator restart
arm and before the mix test's slot input was paced by the codewords still
without a record, failed on 21 seeds on the slot input and on 2 through the
loopback. The 22 seeds concerned passed on
both paths as their own targets once the changes were made, and they are the
seeds from 100 to 137 in ``TOP_MIX_SEEDS``. Their failures fell into three
groups by symptom.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - symptom
     - seeds
   * - Records stop short of the frames sent, with no slot beat, user frame
       or AXI transfer pending, and the head job never reaches its count. The
       run ends at the cycle watchdog (cycle 1,199,999).
     - slot input: 100, 101, 103, 109, 110, 111, 114, 120, 122, 126, 131, 135
   * - The run completes, but ``CNT_DROP_CW`` reads 1 to 3 at the end. Seed
       115 also counts a loss of lock, and in seed 133 a record carries the
       bytes of no frame sent.
     - slot input: 107, 115, 121, 133
   * - The ingest's assertion "correlator restart armed without an order
       change" stops the run.
     - slot input: 119, 127, 132, 134, 137; loopback: 104, 134

Parameter builds
****************

The default build runs every test. Two further builds of the top take the ends
of the parameter ranges, ``test-top-params-low`` with ``NZ_MAX`` 2, ``LLR_W`` 5
and ``N_OUTER`` 4, and ``test-top-params-high`` with ``NZ_MAX`` 8, ``LLR_W`` 8
and ``N_OUTER`` 16. Each runs ``test-top-modes`` on the slot input at M = 16,
both rates, against the model configured alike, and ``test-top-overflow-nz2``
and ``test-top-overflow-nz8`` run the overflow test at M = 16 in them. They are
compiled without C++ optimization, because each runs two short tests.

Aperture combiner testbench
***************************

``test-combine`` runs ``apz_combine`` alone, driven through its ports, against
the combiner of the C reference model. The model is written from the interface
specification, section "Aperture combining", and states the emission rule as
the specification gives it: a combined beat leaves in the first cycle in which
its condition holds and the beat before it has left, and it reaches the ingest
``COMBINE_LAT`` cycles later. Every beat that an input takes goes to the model
with its cycle, so the model gives each combined beat its cycle as well as its
contents.

In every cycle the testbench checks:

* every bit of ``o_ap_tready`` high out of reset and low in reset;
* ``o_valid`` exactly in the cycles in which the model has a combined beat
  reach the ingest, and then the beat number, the 16 counts and the erased
  lanes of every aperture and the absent flags, bit for bit (a combined beat
  due in a reset cycle is dropped by the model and the output is not compared
  then, because the ingest takes nothing in reset);
* the event outputs against bounds from the model: a late beat taken in
  cycle ``c`` must have pulsed ``o_ev_late`` by ``c + COMBINE_LAT + 1``, and
  one that a datapath reset discards must never pulse it, and
  the absence and the absent run of a combined beat that reaches the ingest
  in cycle ``o`` pulse ``o_ev_absent`` and ``o_ev_absent_run`` in ``o`` or
  ``o + 1``, which is one cycle ahead of the register bounds of the interface
  specification;
* ``o_absent_now`` equal to the absent flags of the last combined beat that
  reached the ingest, from that cycle or the next, and 0 after a reset. After
  a restart in cycle ``R`` it may read 0 once the last combined beat before
  the restart has reached the ingest, and it must from ``R + COMBINE_LAT + 2``
  on, until a new combined beat reaches the ingest. The interface
  specification gives no latency for this clear, and the ingest acts on the
  restart in ``R + COMBINE_LAT + 1``.

After each phase of a test the inputs stop until the model has no combined
beat left, and the event counts are compared with the model's totals.

Each aperture presents beats on its own pattern: valid with a given
probability, valid on alternate cycles, or stopped. Its beat numbers follow on
from its last beat unless the test makes them jump, and data and erasure masks
are random. To set the arrival skew, an aperture holds back a beat whose
undelayed number would lead the model's next combined beat by more than a
limit, 31 beats where the skew is to reach the largest that forces nothing and
40 where beats are to be forced. In ``skew`` a beat 32 ahead is let through in
a cycle in which every other enabled aperture holds the next combined beat or
presents it, which is the largest arrival skew that leaves no aperture
absent. In the restart and reset tests the settings
inputs take random values in every cycle without a restart or reset, which the
combiner must ignore, and every enabled aperture that is not stopped presents
a beat in the first cycle after each restart and reset.

The testbench is built with ``N_APERTURE`` 4, 2 and 1 and runs on seed 1, 2
and 3 in those builds. The tests ``silent``, ``alternate`` and ``stop`` need a
second aperture and do not run at 1. The model counts the cases that its beats
reach (stored, each kind of late beat including a number still held, each
reason for leaving, a beat complete in the cycle that the 32-beat rule also
lets it leave, lane shift
with and without the held beat, wrap, jump, timebase set by several apertures,
absent run, a beat stored 31 and 63 ahead, a beat left behind an earlier one,
restart, reset, a beat in the first cycle after either, a combined beat that
left before a restart and reaches the ingest after it, one dropped by a reset,
a late beat dropped by a reset, and an absent run cut short by a restart).
Every run writes all counts to its log and prints the ones that its test must
reach, and it fails when one of them is 0.

.. list-table::
   :header-rows: 1
   :widths: 14 52 22 12

   * - test
     - stimulus
     - cases that must be reached
     - status
   * - ``skew``
     - Delays 499, 0, 200 and 37 slots (the first 31 whole beats), valid 90,
       45, 75 and 30% of cycles, 20% of lanes erased, up to 32 beats of lead,
       12,000 cycles from beat number 0xFA00. Then, with two apertures and
       more, every aperture valid in every cycle, the others stopped for 80
       cycles while aperture 0 runs 31 beats ahead, and 3,000 cycles with
       aperture 0 exactly 32 beats ahead of them. The model must count no
       late and no absent beat.
     - stored, left complete, lane shift with the held beat, wrap; stored 31
       and 63 ahead, left complete at the 32-beat limit (two apertures and
       more)
     - passes
   * - ``silent``
     - The last aperture is enabled and sends nothing for 3,000 cycles while
       the others lead by up to 40 beats, then joins 10 beats ahead of the
       next combined beat. Three times it then stops, and a restart comes
       when it has been absent at 20 combined beats in a row, so that its
       next absent run counts from the restart.
     - left by the 32-beat rule with a silent aperture, absent run, left
       complete, absent run cut by a restart
     - passes
   * - ``alternate``
     - Even apertures valid on even cycles and odd ones on odd cycles, first
       with paired numbers, then after a restart with the odd and then the
       even apertures one number ahead.
     - left complete, late before the next beat, left with an absent aperture
     - passes
   * - ``stop``
     - Aperture 1 stops for 400 cycles, returns with the numbers where it
       stopped for 300 cycles and then jumps to the present ones. Aperture 0
       stops for 600 cycles and returns at the present numbers.
     - left by the 32-beat rule, absent run, late before the next beat, jump,
       left complete
     - passes
   * - ``jump``
     - From 0xFFA0, a jump of 5 forward, one of 10 back, a beat placed 63
       ahead of the next combined beat, one 100 ahead and a jump of 20. Then,
       with two apertures and more, aperture 0 runs 31 ahead of the others,
       which stop, and beats placed 32000, 64000 and 20 ahead in consecutive
       cycles bring its numbers round the circle onto beats it still holds.
     - jump, wrap, late not after the last, late outside the buffer, stored
       63 ahead, left with an absent aperture, late with a number still held
       (two apertures and more)
     - passes
   * - ``late``
     - Six repeated numbers, a slow aperture (40%) behind others that force,
       and four beats placed 64 to 103 ahead.
     - late not after the last, late outside the buffer, late before the next
       beat (two apertures and more)
     - passes
   * - ``disabled``
     - Four phases with the enable masks 0101, 1110, 0000 and 1011 (the low
       bits at fewer apertures). Disabled apertures keep sending.
     - ignored beats, left complete
     - passes
   * - ``restart``
     - 41 restarts at random points of traffic, two of them in consecutive
       cycles, each with a random enable mask and random delays.
     - restart, beat in the first cycle after it, combined beat that left
       before a restart and reaches the ingest after it, left complete
     - passes
   * - ``reset``
     - 40 datapath resets of 1 to 4 cycles at random points of traffic, with
       the settings taken in reset, in the second half with the last aperture
       enabled and stopped.
     - reset, beat in the first cycle after it, combined beat dropped by a
       reset, left complete
     - passes
   * - ``reset-events``
     - Aperture 0 alone repeats a number 1 to 6 cycles before a 4-cycle reset,
       so that the reset discards the late beat without its event in three of
       the six and the event is due in the others. Then, with two apertures
       and more, aperture 1 enabled and stopped, so that an absent beat leaves
       in every cycle, and six resets.
     - reset, late not after the last, late beat dropped by a reset, combined
       beat dropped by a reset, left by the 32-beat rule with a silent
       aperture (two apertures and more)
     - passes

``test-combine`` runs every test on all three builds. A test that fails on the
design runs in a target of its own, ``test-combine-<test>``, and is listed as a
known issue, and none is at present.

The model's combiner has its own hand-worked cases in ``model-selftest``: a
delay of two beats and three lanes with the held beat across the beat
boundary, a missing beat and a jump; two apertures paired across the wrap at
2^16 with a late repeated number and two beats that leave at ``T + 32``; a
silent aperture with a disabled one that keeps sending, 32 forced beats, the
absent run, a late beat before ``T`` and one not after the last; a beat 64
ahead, discarded but forcing, and one stored 63 ahead; the timebase set by the
earlier of two numbers across the wrap; a restart against a reset with
combined beats in flight; an aperture of delay 31 whole beats with another of
delay 0 arriving 32 beats behind it, eight beats complete at the 32-beat limit
with nothing late and the ninth forced; numbers that go round the circle in two
jumps of 32000 onto a beat still held, which is late while the held beat keeps
its data; and late beats 4, 3 and 1 cycles before a two-cycle reset at
``COMBINE_LAT`` 4, of which only the first is counted.

Aperture tests
**************

The aperture tests drive the four aperture inputs of the shipped build through
their own stream driver, which sends numbered beats on each aperture with its
own valid gaps, holds an aperture at most 32 beats ahead of the others, and can
stop an aperture, send on alternate cycles or hold every aperture at once. The
expected values come from the C model: its combiner is fed the beats taken at
the ports, the ``AP_CTRL`` and ``AP_DELAY`` writes and the cycles of the
datapath reset, and the model decodes each frame's codeword from the combined
beats with the scales and erasure metrics of its job. Records are compared byte
for byte, ``ABSENT`` included, and ``AP_ABSENT_CNTa``, ``AP_LATE_CNTa``,
``AP_STATUS`` and ``IRQ_STATUS.AP_ABSENT`` are compared with the model. The
extrinsic checker compares every extrinsic as in the other tests. The
background is 5e-4 photons a slot on every aperture, below the four-aperture
overflow limit, with the scales and erasure metrics of the code and decoder
specification and the marker thresholds of the performance analysis for the
number of apertures enabled.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - test
     - checks
     - status
   * - ``test-top-ap-skew``
     - Four apertures of unequal signal, delays that are not all multiples of
       16 slots, independent valid gaps and arrival skew at the restart.
     - passes
   * - ``test-top-ap-gain``
     - Codewords that the model fails on every aperture alone and that pass
       combined.
     - passes
   * - ``test-top-ap-silent``
     - An enabled aperture stopped and back, a restart with one enabled
       aperture silent, apertures valid on alternate cycles, the absent
       counters, ``AP_STATUS``, the interrupt after 32 absent beats and the
       records' ``ABSENT``.
     - passes
   * - ``test-top-ap-jump``
     - Beat numbers that jump forward and back and wrap at 2^16, the late
       counters, and ``IRQ_STATUS.AP_ABSENT`` set by the absent run of a
       forward jump and cleared, and left clear by late beats.
     - passes
   * - ``test-top-ap-burst``
     - An erasure burst on one aperture and on all.
     - passes
   * - ``test-top-ap-deadtime``
     - Dead-time erasures of 3 to 20 slots after every detection. The symbols
       with two erasure runs in one aperture are counted from the streams as
       drawn, and every frame must hold some (464 to 995 a frame at seed 11).
     - passes
   * - ``test-top-ap-jobs``
     - Jobs with different ``SCALE_a`` and ``E_a`` back to back at different
       M.
     - passes
   * - ``test-top-ap-restart``
     - An ``AP_CTRL`` write and a soft reset in mid-traffic, an access in the
       first cycle after each, lock within two codewords after each restart,
       ``MARKER_BEAT`` after a lock on each aperture alone and the alignment
       procedure of the interface specification (Alignment), with one wrong
       lane shift tried for each aperture instead of all sixteen. The lock
       deadline is two frame periods of combined beats from the first whole
       marker after the restart, and the margin is printed. Each step of the
       alignment waits at most three frame periods of beats and fails if the
       stream ends first.
     - passes
   * - ``test-top-ap-throughput``
     - The case of ``test-top-throughput`` (M = 16, rate 1/2, 8 iterations,
       continuous input) on four apertures with delays of 0, 37, 203 and 96
       slots, bit-exact against the model, cycles a codeword against 12,000.
     - passes, 8,849 cycles a codeword at seed 11
   * - ``test-top-ap-lock-time``
     - Lock regain on four apertures after a loss of lock, from five start
       offsets, counted in combined beats from the first whole marker to the
       lock as ``test-top-lock-time`` counts it, against two frame periods.
     - worst 1.010 frame periods from the first whole marker and 2.001 from
       the first clean beat at seed 11
   * - ``test-top-ap-n2``
     - The skew test on the build with ``N_APERTURE`` = 2.
     - in the suite
   * - ``test-top-smoke-n1``, ``-n2``, ``test-top-modes-slot-16-n1``, ``-n2``
     - The smoke and the M = 16 decode on the builds with one and two
       apertures.
     - in the suite
   * - ``make top-suite-n1``
     - The release 1.0 top-level suite on the build with one aperture (outside
       CI).
     - 38 of the 158 tests run on the RTL before the kept hit in LOCK and
       the record slots for discarded codewords, all passing. The rest were
       not run, and none was run on the present RTL.

Every release 1.0 test drives aperture 0 with consecutive beat numbers from a
start drawn from the seed, with the other apertures idle. Six of them (decode,
sync-loss, soft-reset, modes-slot-32, mix-slot-31 and mix-loopback-32) carry
random beats, beat numbers included, on the disabled apertures 40% of the
time, which must change nothing. The extrinsic checker checks that every
disabled aperture and every aperture the build lacks reaches the ingest with
count 0 and every lane erased.

The front-end testbench adds ``test-frontend-aperture`` (four apertures with
different scales, slots erased in one aperture and fired in another, a slot
fired only where the scale is 0, a span in each aperture, whole-symbol spans
dropped, metrics saturating at 4,095, the worked example of the code and
decoder specification, the marker through aperture 3 alone, and new jobs
between a codeword's first beat and its commit) and
``test-frontend-restart`` (the cycle in which the ingest acts on a combiner
restart, ``MARKER_BEAT``, a restart meeting a hit, a restart in loopback and
the absent apertures of stored and lost codewords). The inner SISO testbench
adds two to four apertures with dead time and bursts, up to four spans on one
slot and saturated slot metrics, and the decoder core decodes three codewords
of two to four apertures.

Rare cases in the unit testbenches
**********************************

These tests run the unit testbenches on cases that the suite had left out and
that the top-level tests can reach only by chance. Each runs a binary that
another unit test already builds, with a run argument that selects the case.

.. list-table::
   :header-rows: 1
   :widths: 20 50 18 12

   * - test
     - checks
     - covers
     - status
   * - ``test-regs-queue``
     - A push in the access cycle of the count end of the only job held, a
       ``JOB_CMD`` write with ``FLUSH`` and ``PUSH``, and one with ``ABORT``
       of the head id and ``PUSH``. Each ends the old job with its id and
       ``LAST_END``, sets ``JOB_END`` without ``JOB_REJECT``, keeps acceptance
       off in the cycle after the write and then offers the pushed job alone
       at the head, with its own settings and the next sequence number.
       ``test-top-flush-provisional`` places the ``FLUSH`` and ``PUSH``
       write next to the commit of a provisional codeword at the top level.
     - Job queue: a job that ends in the cycle of a push
     - passes
   * - ``test-iterctl-edges``
     - An abort or watchdog expiry 3 to 12 cycles after the done of outer
       pass 1, on a codeword that passes at that pass (result kept, no stop
       flag) and on one that never passes (stopped after one outer pass). A
       double-bit error then cancels an inner pass and, in a second run, an
       outer pass whose SISO never answers. The stuck flag rises 1,024 to
       1,028 cycles after the cancel, stays high for 2,100 cycles with no
       record, and the datapath reset clears it before two more codewords
       decode.
     - Stop after a completed pass; cancel not acknowledged by either SISO
     - passes
   * - ``test-frontend-provisional``
     - The job's descriptor is withdrawn for three cycles while the
       provisional codeword behind the first marker is still filling, and the
       controller takes no codeword. That codeword leaves no record, no
       codeword is dropped, so its buffer was freed, and the next three are
       offered as the model gives them, with one lock and no loss.
     - Job end while a provisional codeword fills
     - passes
   * - ``test-frontend-verify-move``
     - Copies of the marker that reach ``ACQ_THR`` while the first codeword waits for VERIFY, on five clean M = 16 frames with 10% input gaps: one copy 1,000 beats into frame 0's codeword, two copies 3 beats apart there, and one copy 5 beats ahead of frame 1's marker, over the end of frame 0's codeword. The input is checked first: only the five markers and the copies reach ``ACQ_THR``. The first copy moves VERIFY and discards frame 0's codeword without a record, a second copy comes while the old check beat is pending and does not move VERIFY, and frame 1's marker at the old check beat locks the old position. The sync states are SEARCH, VERIFY, LOCK, with one lock at the last beat of frame 1's marker and no loss, and frames 1 to 4 are offered as the model gives them. Each case runs again with the controller taking no codeword until the input has ended, so frames 1 to 3 are stored only if every discarded codeword gave its buffer back at once, and frame 4 is dropped (one codeword of 3,780 beats).
     - Sync states: a hit at ``ACQ_THR`` in VERIFY; Slot input: the buffer of a discarded codeword
     - passes (79,554 checks)
   * - ``test-frontend-discard-room``
     - Frames 0 and 1 wait while the controller takes no codeword, a late slip of 9 beats ends the FLYWHEEL codeword at the old position sync-lost, and frame 2's provisional codeword takes the third buffer, so four codewords wait. Frame 3's marker then comes 1 to 3 beats early (VERIFY moves) or late (VERIFY misses and SEARCH finds it), without gaps and at 2 beats with 10% input gaps, or on time with the descriptor withdrawn for two cycles just ahead of its check beat. Each discards frame 2's codeword within the compressor's latency before frame 3's first beat, which must be stored because only three accepted codewords wait and a buffer is free. Frame 4 is then dropped (one codeword of 3,780 beats), and frames 0, 1, the sync-lost codeword, 3 and 5 are offered, with the sync states, two locks and one loss.
     - Slot input: a discarded codeword no longer counts among the codewords that wait
     - passes (136,395 checks)
   * - ``test-frontend-early-slip``
     - Early slips in LOCK on six clean M = 16 frames with 10% input gaps. The beats from the middle of frame 2's codeword on are moved 32 or 33 beats ahead, so frame 3's marker ends on the last beat of frame 2's codeword or one beat before it, at ``LOSS_COUNT`` 3 and 1. The input is checked first: only the markers reach ``ACQ_THR`` and the expected position stays below ``LOCK_THR``. Frame 2's codeword fills on at the old position and is accepted, sync goes SEARCH, VERIFY, LOCK, VERIFY, LOCK, the loss is counted once at the expected beat, ``MARKER_BEAT`` takes frame 3's marker in the cycle of the loss, in which ``STATUS.SYNC`` shows VERIFY, lock comes at the end of frame 4's marker, one frame period after the kept hit, and frames 4 and 5 are the next codewords, taken in LOCK. With a copy of the marker 1,000 beats into frame 2's codeword the copy is given up for the later hit, and ahead of a 5-beat slip the hit between codewords enters VERIFY at once and frame 3's codeword is committed. Copies in the middle, on the last and on the first beat of a locked codeword, with every marker in place, leave sync in LOCK with one lock, no loss, ``MARKER_BEAT`` at the markers alone and every frame as the model gives it.
     - Slips: an early marker whose hit comes while a codeword fills; a false hit in LOCK costs nothing; lock-regain target
     - passes (151,638 checks)
   * - ``test-inner-cancel``
     - At every M, a one-cycle cancel in the cycle after the start of a first
       pass. No request follows the cancel, done comes within 8 cycles, and a
       first and a second pass on the same slot then match the model's
       extrinsics.
     - Cancel while a pass initialises
     - passes
   * - ``test-dma-soft-status``
     - 24 soft resets at random points of a traffic whose write responses
       return 20 to 80 cycles after their bursts, so that most meet owed
       responses, with the lost-to-reset records checked as in ``test-dma``.
       Every record is read by software with its bytes, and one record event
       is counted for every record.
     - Soft reset while data responses are owed
     - passes on seeds 9 and 1
   * - ``test-dma-soft-resp``, ``test-dma-soft-resp-9``
     - 12 soft resets, each requested from three cycles before to two cycles
       after the response to the last data burst of a record returns (every
       response 60 cycles after its burst), so that the record's status write
       meets the drain. The checks are those of ``test-dma-soft-status``,
       and a decision buffer is returned only while the DMA owns it.
     - Status write of a record at the start of a soft reset
     - passes on seeds 5, 2 and 9

Interleaver checker
*******************

The checker ``apz_ileave_check`` is bound into the extrinsic memory in
``test-ileave``, ``test-core`` and every top-level test (Design description,
Extrinsic memory). In every checked pass it requires that each entry is read
before it is written (``a_inner_read_first``, ``a_outer_read_first``), and
that an inner write goes to an entry that the same lane read for the same
symbol (``a_inner_read_same_symbol``). The first rule alone misses a write
that is moved onto an entry the pass has already read. At M = 16 the four
segments are read side by side, so a write moved into another segment at the
same symbol is such a write, and the first rule alone catches it only from
M = 32 on.

This was shown with a deliberate test bug applied to a copy of the tree, never
to the design. In the copy the write side of the extrinsic memory takes each
segment's symbol from the next segment:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - file
     - old text
     - new text
   * - ``rtl/apz_ileave.sv``, ``u_in_wr_lanes``
     - ``.i_sym (i_in_wr_sym),``
     - ``.i_sym ({i_in_wr_sym[0], i_in_wr_sym[MAX_SEGS-1:1]}),``

``make test-ileave`` was run on two such copies, one with the checker before
the second rule and one with the present checker. Each build (8, 4 and 16
outer engines) was also run with ``+verilator+error+limit+10000000``, so that
the run goes on past the first failed assertion and every M is seen. The table
gives the failed assertions of one run at each M, over the three builds and
both rates.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - M
     - ``a_inner_read_first``, first rule alone
     - ``a_inner_read_first``, present checker
     - ``a_inner_read_same_symbol``, present checker
   * - 16
     - none
     - none
     - 40,676 to 40,923
   * - 32
     - 7,812 to 8,302
     - 9,047 to 9,575
     - 31,270 to 31,818
   * - 64
     - 15,227 to 15,840
     - 17,239 to 17,877
     - 22,967 to 23,636
   * - 128
     - 16,619 to 17,456
     - 18,392 to 19,089
     - 21,719 to 22,451

With the first rule alone, every build of the plain ``make test-ileave`` ran
M = 16 at both rates and stopped at M = 32 on the bank-conflict assertion
``a_inner_write_banks``, which the random symbols of the unused segments
trigger there. With the present checker every build stopped in the first
checked pass at M = 16, rate 1/2, on ``a_inner_read_same_symbol``: slot 0,
entry 3,904 written by lane 0 for symbol 31 and read by lane 4 for symbol 976
(symbol 31 of segment 1). The read-data comparison of the testbench fails at
every M in both copies. The first rule counts more at M = 32 and above in the
present checker because a position past the end of the codeword now always
counts as never read. The unmodified tree passes ``test-ileave``,
``test-core`` and ``test-top-smoke`` with the present checker.

Coverage
********

Every simulation build of the suite is made with Verilator's line and user
coverage, so the tests run once for their checks and for coverage. Each run of
a testbench binary writes its own data file, named after its test and run, in
``build/coverage/dat``. ``make coverage`` merges these files with
``verilator_coverage`` and counts the points of the design files (``rtl/``)
only, with the testbench excluded at build time. It fails when a test of the
suite has left no data file, when a line or branch figure is below 90%, when
an exclusion is hit or matches no point, or on a cover point as below. Tests
listed as known issues are not required to leave data.

The figures are counted as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - figure
     - counted over
   * - lines
     - Every source line that a Verilator line point spans. A line is hit when
       any point that spans it was hit in any build and run. Verilator's line
       points are the statement blocks, with one point for every arm of an
       ``if`` or ``case``.
   * - branches
     - Every arm: the ``if``, ``else`` and ``case`` item points among the line
       points, and Verilator's branch points, which are both arms of every
       conditional operator and of every ``if`` without an ``else``.

A point in a module that is built with several parameter sets counts once,
hit when any build hit it. The top-level build counts neither the SISOs nor
the extrinsic memory (``apz_inner_*``, ``apz_outer_*``, ``apz_ileave*`` and
``apz_maxstar``). With counters there, ``test-top-errors`` took 1.6 times the
processor time of an uninstrumented build, measured when the top level was
compiled at -O0. Without them it takes no more than 1.2 times, as ``test-core``
does with every unit counted at -O1, and these units are counted in their own
unit and core builds.

Exclusions are listed in ``dv/cov/exclusions.txt``, one range of lines of a
file a line, each with its reason. Only lines that no legal build can reach
are excluded, such as the bodies of constant functions that are evaluated
during elaboration.

Cover points
============

The corner cases of this plan are cover properties in ``apz_cov_scppm``,
which is bound into ``apz_scppm`` in the top-level builds. Verilator counts
each property in its user coverage, once for every cycle in which it holds,
and ``make coverage`` sums the counts over every top-level run, lists each
point with its count and names the points that were not hit. A point that was
not hit, or that is declared in ``apz_cov_scppm`` and missing from the data,
fails the target. A record below is the status record of
one codeword at the handshake from the iteration controller to the output DMA,
and a decoded record is one with data that was neither aborted nor stopped by
the watchdog or by a double-bit error.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover point
     - holds in the cycle of
   * - ``cp_crc_pass_iter1``
     - a good decoded record with ITERS 1
   * - ``cp_crc_pass_later``
     - a good decoded record with ITERS above 1
   * - ``cp_iter_limit``
     - a decoded record that failed its CRC at the iteration limit
   * - ``cp_all_iterations_early_stop_off``
     - a decoded record with early stopping off, at the limit and CRC_OK
   * - ``cp_m16_rate12`` to ``cp_m128_rate23``
     - a good decoded record of that M and rate (eight points)
   * - ``cp_loopback_decoded``
     - a good decoded record in loopback
   * - ``cp_ext_double_mid_iteration``
     - a double-bit error in the extrinsic memory while a SISO runs
   * - ``cp_ext_single_corrected``, ``cp_channel_single_corrected``
     - a corrected single-bit error in the extrinsic memory or the channel
       store
   * - ``cp_channel_double``
     - a double-bit error in the channel store
   * - ``cp_record_ecc_ded``
     - a record with ECC_DED
   * - ``cp_symbol_over_nz_max``
     - a compressed symbol with more than NZ_MAX firing slots
   * - ``cp_record_overflow_crc_ok``
     - a decoded record with OVERFLOW whose CRC passed, reported failed
   * - ``cp_marker_erased_in_lock``
     - the step from LOCK to FLYWHEEL at a missed marker
   * - ``cp_flywheel_back_to_lock``
     - the step from FLYWHEEL back to LOCK
   * - ``cp_lock_loss``, ``cp_lock_regain``
     - a loss of lock, and a lock after a loss
   * - ``cp_sync_lost_record``
     - a record with SYNC_LOST
   * - ``cp_relock_start_two_decoding``
     - a channel buffer taken for a provisional codeword within 16 cycles
       of the step from FLYWHEEL to VERIFY, while both SISOs run
   * - ``cp_w_stall_codeword_start``
     - the start of a codeword while the AXI write data channel is stalled
   * - ``cp_drop_while_w_stalled``
     - a dropped codeword while the write data channel is stalled
   * - ``cp_ring_full_record_waiting``
     - a record waiting at a full ring
   * - ``cp_axi_error``, ``cp_bresp_timeout``
     - an error response, and a response timeout
   * - ``cp_bursts_at_limit``, ``cp_response_at_limit``
     - 8 write bursts outstanding at the AXI port (from the address handshake
       to the response), and a response returning with 8 outstanding
   * - ``cp_abort``, ``cp_abort_mid_decode``
     - a record with ABORTED, and one that also carries data
   * - ``cp_watchdog``
     - a record with WATCHDOG
   * - ``cp_flush``
     - a job flush
   * - ``cp_mode_change``, ``cp_rate_change``
     - a job taken with another M or rate than the job before
   * - ``cp_encoder_length_error``
     - a user frame of the wrong length
   * - ``cp_soft_reset_axi_busy``
     - a soft reset request with an AXI address or data transfer on offer
   * - ``cp_soft_reset_decoding``
     - a soft reset request while the decoder is busy
   * - ``cp_soft_reset_halted``
     - a soft reset request while the DMA is halted
   * - ``cp_lost_to_reset``
     - the lost-to-reset records after a soft reset
   * - ``cp_ap0_number_wrap``
     - a beat of aperture 0 whose number wraps from 0xFFFF to 0
   * - ``cp_ap_upper_beat``
     - a beat taken on aperture 1, 2 or 3
   * - ``cp_ap_unequal_signal_good``
     - a good decoded record with four apertures enabled, none absent, and four different SCALE values
   * - ``cp_ap_unaligned_delays``
     - a combined beat of four present apertures whose delays all differ, one of them not a multiple of 16 slots
   * - ``cp_ap_independent_gaps``
     - exactly two of four enabled apertures offering a beat
   * - ``cp_ap_arrival_skew``
     - the timebase of the combiner set while an enabled aperture has not yet delivered a beat
   * - ``cp_ap_weak_good``
     - a good decoded four-aperture record with every SCALE at or below 57 (signal to background of 1,200 or less), the scales at which the model fails every codeword of ``test-top-ap-gain`` on each aperture alone
   * - ``cp_ap_two_aperture_good``
     - a good decoded record of the two-aperture build with both apertures present
   * - ``cp_ap_absent_run_in_lock``
     - 32 absent beats in a row on one aperture while locked
   * - ``cp_ap_absent_return``
     - an aperture present in the combined beat after one in which it was absent
   * - ``cp_ap_record_absent``
     - a decoded record with a nonzero ABSENT field
   * - ``cp_ap_silent_from_restart``
     - an enabled aperture absent that has sent nothing since the restart
   * - ``cp_ap_alternate_cycles``
     - apertures 0 and 1 valid on alternate cycles for 16 cycles
   * - ``cp_ap_alternate_from_restart``
     - the first combined beat after a restart while apertures 0 and 1 alternate
   * - ``cp_ap_number_ahead``, ``cp_ap_number_behind``
     - a beat number more than one past the aperture's last, and one at or before it
   * - ``cp_ap_late_beat``
     - a late beat discarded by the combiner
   * - ``cp_ap_upper_number_wrap``
     - a beat number of aperture 1, 2 or 3 wrapping from 0xFFFF to 0
   * - ``cp_ap_combined_wrap``
     - a combined beat number wrapping
   * - ``cp_ap_burst_one``
     - 16 combined beats in a row with one present aperture wholly erased and another not
   * - ``cp_ap_burst_every``
     - 16 combined beats in a row with all four apertures present and wholly erased
   * - ``cp_ap_erased_after_count``
     - an erased slot directly after a slot with a count on the same aperture (dead time)
   * - ``cp_ap_two_erasure_runs``
     - two separate erasure runs of one aperture in one symbol, at the compressor's input
   * - ``cp_ap_job_change_good``
     - a good decoded record whose M and every SCALE and ERASE differ from the last decoded record
   * - ``cp_ap_restart_in_lock``, ``cp_ap_soft_reset_in_lock``
     - an ``AP_CTRL`` restart, and a soft reset request, while locked
   * - ``cp_ap_access_after_restart``
     - an APB transfer in the first cycle after the ``AP_CTRL`` write
   * - ``cp_ap_valid_in_reset``
     - an enabled aperture offering a beat during the soft datapath reset
   * - ``cp_ap_ctrl_after_soft_reset``
     - an ``AP_CTRL`` write in its access phase in the first cycle after the soft datapath reset
   * - ``cp_ap_lock_after_restart``, ``cp_ap_lock_after_soft_reset``
     - LOCK within three frame periods of combined beats after a restart in lock, and after a soft reset (the bound counts from the restart, so it allows the first whole marker one frame)
   * - ``cp_ap_lock_upper_alone``
     - LOCK with exactly one aperture enabled, not aperture 0

The aperture points (``cp_ap*``) can also be checked over the aperture tests
alone: ``make coverage-ap``, after those tests have run, counts only these
points over those tests' own data and fails on any point they did not hit.
Several of them (unequal signal, unaligned delays, independent gaps, arrival
skew and beats on the upper apertures) are hit by almost every aperture test,
so they tell the cases apart poorly, and none is split by aperture.

Coverage results
================

In the last run of ``.ci/run`` (``make test`` followed by ``make coverage``),
with all 291 tests passing, 2,002 of 2,038 design lines (98.2%) and 1,559 of
1,625 branch arms (95.9%) were hit, with the 10 exclusions applied, and all 76
cover points were hit.

Most of the branch arms that were not hit are in two groups. In the first are
the items of a ``case`` that only returns constants inside a package function
(``seg_len``, ``last_window``, ``seg_start`` and ``group_seg`` of the inner
SISO's package, ``mode_symbols``, ``mode_segments``, ``mode_frame_beats`` and
``marker_slot`` of the design package, and ``kind_of`` of the outer ACS). These
functions run with every M, and Verilator counts each call of the function, but
it counts none of these items, so 33 lines and 33 arms read as not hit. They are
not excluded. The second group is the saturation arms of the inner SISO's
argument and offset clamps and metric and LLR saturation, of the outer ACS,
engine and recursion, and the 16-bank address split of the extrinsic memory.
Each of these arms is an ``if`` whose only statement is a ``return``, and the
C++ that Verilator generates for it holds no increment of its counter in any
build, so it reads as not hit whatever the inputs. The inner SISO test does
drive alpha and beta to their positive limit, and it fails when none does.

Testbench components
********************

``test-tb-common`` checks the components themselves. The slot source feeds
the sink through random valid gaps and back-pressure and every beat arrives in
order. A scripted master writes 40 bursts of random length, strobes and
address, some data ahead of its address, into the AXI slave under random
back-pressure, a write-channel stall, response delays, two error responses and
one withheld response, and the slave's memory and responses are compared with
the script. The APB driver writes and reads a register slave with wait states
and captures PSLVERR. Seven negative runs each make one illegal transfer (WLAST
early, WLAST missing, WLAST wrong on data sent ahead of its address, AWVALID
dropped, write data changed while waiting, a burst across 4 KiB, a response
before the last beat), and the target passes only when each of them fails on
the expected rule.
