Alpheratz-SCPPM top-level test plan
###################################

The top-level testbench instantiates ``apz_scppm`` by its ports with the
reusable testbench components: a slot-stream source, an AXI4 write slave with
a sparse memory, stalls, response delays, error injection and a slave-side
protocol checker, an APB4 driver and a cycle watchdog. The user-frame input is
idle and the encoded output must stay idle in the tests written so far. Expected values come
from the C reference model over DPI. Every test is a make target that prints
the closing line "N passed, N failed" and exits non-zero on a failure, with
fixed seeds and assertions on.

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
     - Two jobs queued back to back, M = 16 rate 1/2 (limit 16) then M = 128 rate 2/3 (limit 4), and M = 64 rate 1/2 (limit 10) then M = 32 rate 2/3 (limit 4), each with its own LLR scale and erasure metric and a count of two. The old job's second codeword is weak, so it runs to its limit, and the first codeword of the new M follows its last beat directly. The old job ends by count while that codeword fills, and software loads the new thresholds at the job end. Both codewords of each job are accepted and decoded under their own job's settings, the new job's first record follows the old job's last within one inner pass (so the two decoded side by side), CNT_LOCK is 2 and CNT_LOCK_LOSS is 0.
     - M or rate change between jobs; every accepted codeword yields one record
     - passes
   * - ``test-top-jobs-abort``
     - As ``test-top-jobs`` at M = 16 then M = 128, with ``JOB_CMD.ABORT`` of the old job's id once both codewords of the new job are taken and the old job's last codeword still decodes. That codeword is reported failed with ABORTED and the decisions of its last completed pass, the new job's codewords match the model and the new job stays at the head.
     - Abort of a job that is no longer at the head
     - passes
   * - ``test-top-jobs-flush``
     - As ``test-top-jobs-64``, with the old job's count at 0 and ``JOB_CMD.FLUSH`` while its second codeword fills. The job ends by flush, the filling codeword is decoded normally and the new M is found directly behind it.
     - Flush in mid-job with a change of M
     - passes
   * - ``test-top-resets``
     - Three soft resets at random points of continuous traffic with write responses held back, under the protocol checker. The next frame's first beat waits on the slot input through the datapath reset and is taken in its first cycle, APB reads run back to back across the reset, and LOST_UPTO is read as NEXT_SEQ. The records are contiguous in sequence number with each once, the lost-to-reset records come first and lie below LOST_UPTO, and the first frame after each reset is decoded. Then a hard reset in mid-traffic, an ID read whose access phase and a slot beat fall in the first cycle after it, the reset values, lock at the second marker and the records of the next frames.
     - Review 6 and 7; resets
     - passes
   * - ``test-top-modes``
     - Random frames at every M and both rates through the Poisson channel with background, decisions and record flags against the model's fixed-point decoder, including frames that fail.
     - Bit-exact decisions; every accepted codeword yields one record
     - planned
   * - ``test-top-first-cw``
     - The first codeword after the hard reset, and a channel buffer freed by an early CRC stop of the older codeword while the next codeword is still filling. An assertion checks that no row is read from a filling buffer.
     - Review 1
     - partly (the first codeword after the hard reset in test-top-resets)
   * - ``test-top-crc-iter1``
     - A clean, strong codeword that passes its CRC after the first outer pass with early stopping on: ITERS is 1 and the record is good. With early stopping off it runs to the limit.
     - Corner case: CRC pass at iteration 1
     - partly (test-top-errors, early stopping on)
   * - ``test-top-ecc``
     - INJ_CMD single and double flips into the channel store and the extrinsic memory while a codeword is in mid-iteration. A single flip is corrected and counted and the decisions match the model. A double flip cancels the pass, the record carries ECC_DED, and the next codeword, arriving at once, still matches the model. Run at M = 16 and 128.
     - Corner case: double-bit error mid-iteration; review 8
     - partly (test-top-errors, a double flip into the extrinsic memory at M = 16)
   * - ``test-top-overflow``
     - Symbols with more than NZ_MAX nonzero slots (directed at one symbol, and random at a background above the NZ_MAX limit). The kept pairs follow the tie rule, OVF_COUNT matches the model and the record is failed with OVERFLOW even when the CRC passes. Built at NZ_MAX 2, 4 and 8.
     - Corner case: symbol over NZ_MAX; review 12
     - partly (test-top-errors, one directed symbol in the default build)
   * - ``test-top-erasure``
     - Erasure bursts across data symbols decode bit-exactly against the model with the erasure metric. An all-erased codeword runs to the iteration limit and reports failure.
     - Review 4; all-erased codeword
     - partly (test-top-errors)
   * - ``test-top-sync-burst``
     - An erasure burst over a marker in LOCK: FLYWHEEL keeps acceptance, LOSS_COUNT misses drop lock, and clean input regains it. A one-beat slip after a burst is followed within two codewords.
     - Corner case: marker hit by an erasure burst; review 9
     - partly (test-top-errors, a burst over one marker)
   * - ``test-top-lock-time``
     - Clean input started at offsets spread over one frame period at each M. LOCK is reached within two frame periods plus one marker, and the provisional codeword is committed.
     - Review 10; lock-regain target
     - passes at M = 16, offsets 0, 1, 31 and 1,906 beats
   * - ``test-top-axi-stall``
     - The AXI write channel (AW, W and B in turn) stalled while the next codewords arrive: the decision buffers fill, acceptance stops, codewords are dropped and counted, nothing accepted is lost, and traffic resumes in order when the stall ends. The slave-side protocol checker runs throughout.
     - Corner case: stalled AXI write channel
     - passes
   * - ``test-top-ring-full``
     - A ring with two entries and software reading slowly: the DMA stalls before writing entry RING_WR_IDX, and a RING_RD_IDX write in the cycle of the full check delays it by one cycle only.
     - Flow control
     - planned
   * - ``test-top-axi-err``
     - An error response on a frame burst: the DMA halts with AXI_ERR and HALTED, a soft reset writes lost-to-reset records, and the sequence numbers of all records are contiguous with each appearing once.
     - Review 7
     - planned
   * - ``test-top-soft-reset``
     - Soft resets at random points of the AXI traffic (AWVALID raised, W beats owed) under the protocol checker, with responses held back so that they arrive after the reset. Lost-to-reset records cover every accepted, unreported codeword, and the next frame's status is written only after its own responses.
     - Review 5, 6 and 7; reset under traffic
     - partly (test-top-resets)
   * - ``test-top-bresp-timeout``
     - A write response that never arrives: TIMEOUT and CNT_BRESP_TIMEOUT after BRESP_TIMEOUT cycles, and only the hard reset clears the halt.
     - Review 5
     - planned
   * - ``test-top-cancel``
     - Watchdog, abort and double-bit-error stops injected in mid-pass at M = 16 and 128, with the next codeword arriving at once. The cancelled codeword is reported with its flag, its resources are freed only after the SISO acknowledges, and the next codeword matches the model.
     - Review 8
     - planned
   * - ``test-top-jobs``
     - Jobs with different M, rate, iteration limit and LLR scale back to back, flush and abort in mid-job, a refused push. Codewords in flight keep the settings they were accepted with.
     - M or rate change between jobs
     - planned
   * - ``test-top-reset``
     - The hard reset alone and the soft reset alone, each in mid-traffic, and an APB access and a slot beat in the first cycle after each reset ends. No port accepts a transfer while its logic is in reset.
     - Resets
     - partly (test-top-resets)
   * - ``test-top-encoder``
     - Encoder frames at every M and both rates against the model, back-pressure on the output, wrong-length frames, and the throughput of one codeword per frame period at M = 16 with no gap.
     - Review 3
     - planned
   * - ``test-top-loopback``
     - The encoder's stream decoded in loopback with the decoder stalled, so the encoder is held between codewords and nothing is dropped.
     - Loopback
     - partly (loopback to lock and three records, the decoder not stalled)
   * - ``test-top-throughput``
     - Continuous input at M = 16, rate 1/2, a fixed 8 iterations and early stopping off: cycles per codeword measured against 12,000.
     - Throughput target
     - passes, 8,833 cycles per codeword
   * - ``test-top-irq``
     - IRQ_STATUS events against W1C writes in the same cycle, counter clears against events, o_irq timing.
     - Simultaneous requests
     - planned

Design review findings 11 (state-metric loop timing) and 14 (memory macros) are
covered by the synthesis and timing runs, and finding 13 (maxstar table) by the
primitive unit test. Finding 2 is covered by the unit testbenches of both SISOs
and by the bit-exact decisions of ``test-top-modes``.

Parameter builds
****************

The default build runs every test. ``test-top-modes`` and ``test-top-overflow``
also run in builds with ``NZ_MAX`` 2 and 8, ``LLR_W`` 5 and 8, and
``N_OUTER`` 4 and 16, each against the model configured alike.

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
