Formal proofs
#############

Three parts of the block are proved with SymbiYosys at small sizes: the FIFO
primitive, the ownership of the decision buffers in the iteration controller,
and the ring index and response counts of the output DMA. These are the
properties that random simulation reaches least easily, because a fault in
them shows only after a rare interleaving of handshakes. ``make formal`` runs
all three and fails on a missing tool, a tool error, a counterexample or an
undecided proof. It is not part of CI.

Every property is written as a concurrent assertion at the end of its module,
under ``ifndef SYNTHESIS``, so the Verilator tests check it as well. Yosys
accepts a clocked ``assert property`` of one expression only, so an
implication is written as ``!a || b`` and a previous-cycle value is kept in a
register of the assertion section that is cleared by the reset. Each proof
has a wrapper in ``dv/formal`` that instantiates the unit, assumes a reset in
the first cycle, constrains the inputs to what the neighbouring units and the
specification allow, and adds the invariants that the induction step needs.
The wrappers read internal state through the hierarchy and never drive it.

Method
******

Every proof runs in prove mode, which is k-induction with the ``smtbmc``
engine and the Bitwuzla solver. The base case checks every assertion on all
traces from reset up to the stated depth, and the induction step shows that
any run of that many cycles that satisfies the assertions is followed by a
cycle that satisfies them too. A pass therefore holds for traces of any
length. Note that the depth is the induction length, not a bound on the
traces that were checked.

FIFO (``apz_fifo``)
*******************

The FIFO is proved at a width of 4 bits and depths of 3 and 4, so both the
power-of-two and the wrapping pointer cases are covered. The wrapper tags two
pushed entries, chosen freely by the solver, with ``a`` pushed before ``b``.
It counts the entries ahead of each one as they are popped and checks that
each tagged entry reaches the head with the data it was pushed with, leaves
exactly once, and leaves after every entry pushed before it. Because the
choice is free, a lost, duplicated or reordered entry anywhere in the stream
fails one of these checks. The tagged-entry checks (``f_``) live in the
wrapper only. In simulation the same order is checked by the primitive
testbench, which compares the FIFO with a queue under random push and pop.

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
``f_a_head``, ``f_b_head`` a tagged entry reaches the head with its data
``f_order``,               ``b`` leaves after ``a``
``f_order_done``
``f_a_once``, ``f_b_once`` a tagged entry leaves once
=========================  =================================================

Decision buffers (``apz_iterctl``)
**********************************

Decision buffer ownership is kept in the iteration controller. A buffer is
free, bound to one codeword from acceptance to its status record (reserved
while the codeword waits, written by the outer SISO during its pass, checked
while the CRC result is pending), or held by the DMA from the record hand-over
until the DMA returns it. The proof runs at four outer engines with the
default three decision buffers, two slots and four codeword contexts.

The decision buffer unit (``apz_decbuf``) is cut from the proof. Its CRC
result, its buffer number, its idle flag and its read data are free on every
cycle, so every CRC outcome and every drain time is covered. The wrapper
assumes that the SISOs signal done only during a pass and are idle when a pass
starts, that the DMA reads and returns only buffers that it holds, that
decisions arrive only during an outer pass and for its buffer, and that a
ready codeword is held until it is taken. These are the environment
assertions of the controller (``a_start_idle``, ``a_in_done_expected``,
``a_free_owned``, ``a_read_owned``, ``a_decisions_owned``, ``a_rdy_stable``),
which simulation checks against the real neighbours.

=========================  =================================================
assertion                  meaning
=========================  =================================================
``a_dec_exclusive``        no buffer is bound to two live codewords, or bound
                           and held by the DMA at once
``a_dec_take_free``        a codeword is bound only to a free buffer
``a_dec_writer``           the buffer of a running outer pass belongs to the
                           codeword in that pass
``a_dec_handover``         a record hands its buffer to the DMA only if the
                           DMA does not already hold it
``a_dec_returned``         a buffer returned by the DMA is free in the next
                           cycle
``a_ctx_count``            the codeword count never exceeds four
``a_slot_exclusive``       no slot is used by two codewords
``a_cmp_stable``           a record is held until it is taken
=========================  =================================================

Together, ``a_dec_handover`` and ``a_dec_returned`` make every buffer go to
the DMA once per record and come back once. That the DMA returns each buffer
once per committed record, and only a buffer it holds, is checked by
``a_free_owned`` in the top-level tests, where both units are real.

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
``a_record_order``         numbers
=========================  =================================================

The burst shape assertions of the write engine (``a_aw_4k`` and
``a_aw_shape``) are removed from this proof, because their induction would
need invariants on every stored address. They are checked in simulation only,
as is the burst length check of the write engine, which keeps a queue and is
compiled out for the prover by the ``FORMAL`` define.

Results
*******

The results below were measured with ``make formal``. CPU time is the solver
time of each proof as reported by SymbiYosys. The whole target took 31 s of
wall time on a shared eight-core machine, including the Yosys front end.

=================  ===========  =====  ======  ========
proof              mode         depth  result  CPU time
=================  ===========  =====  ======  ========
FIFO, depth 3      k-induction  8      pass    2 s
FIFO, depth 4      k-induction  8      pass    3 s
decision buffers   k-induction  6      pass    5 s
DMA ring           k-induction  4      pass    21 s
=================  ===========  =====  ======  ========

Every proof closes by induction, so none is left as a bounded check.
