Alpheratz-SCPPM gate-level checks
#################################

Two checks run on the synthesized netlist of ``apz_scppm``, outside CI and
after ``make synth``. ``make gate`` simulates the netlist in Icarus Verilog
from unknown initial values and checks that it leaves reset with every control
output known. ``make gate-decode`` runs a loopback decode of three user frames
on the RTL and then on the netlist in Verilator. Both take the netlist that
synthesis writes for the default unit, and ``GATE_NETLIST`` names another one.
A target fails when the netlist, a tool, a cell model or the pass line of the
simulation is missing, or when the simulation runs out of time.

Models
******

For Icarus the standard cells use the ASAP7 Verilog models of the PDK with
zero delay. Verilator was stopped after 21 minutes in its front end on the
flat netlist with these models, before any C++ was written, so for the decode
the netlist is first rewritten by Yosys. It reads the Liberty files of the
corner that synthesis used (RVT, SS), which turns every standard cell into
Yosys gates from its ``function`` and ``ff`` groups, flattens the cells into
the top module and writes plain Verilog of AND, OR and NOT assignments and
positive-edge flip-flops. Logic that drives nothing, such as the unused
inverted output of a flip-flop, is dropped.

The PDK's Verilog models of the register-file macros do not have the pins of
their Liberty files, and its RAM models merge a written word with the old one
by OR. The macros therefore stay instances in both routes and are simulated by
the testbench's own behavioral model of each macro used, with the pins and
widths of the macro's Liberty file.

.. list-table:: Macro models
   :header-rows: 1
   :widths: 24 76

   * - macro
     - behavior
   * - ``fakeram7_256x34``
     - one port. A read (``ce_in`` high, ``we_in`` low) returns the word in
       the next cycle. After any other cycle ``rd_out`` is unknown.
   * - ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - one read and one write port on one clock, with a per-bit write mask.
       After a cycle without a read, or with a read of the word written in
       the same cycle, ``rdata_out`` is unknown.

A write with an unknown enable or an unknown address makes every word of the
macro unknown, because it may have written any of them. Verilator has no
unknown value, so there an unknown read word is a random one.

Reset check
***********

Every flip-flop and macro word starts unknown. ``i_rst_n`` is held low for 16
cycles with the inputs idle: every valid low, every ready high, the APB bus
idle and the data inputs 0. After the release the testbench watches the
control outputs for 400 cycles and then during the register accesses below, and
fails if any of them is unknown in any cycle, naming the output and the first
cycle.

.. list-table:: Control outputs and their levels after reset
   :header-rows: 1
   :widths: 30 70

   * - output
     - level checked
   * - ``o_slot_tready``
     - known, and 1 after 400 cycles
   * - ``o_data_tready``
     - known
   * - ``o_tx_tvalid``
     - known, and 0 after 400 cycles
   * - ``o_tx_tlast``
     - known
   * - ``o_m_awvalid``, ``o_m_wvalid``
     - known, and 0 after 400 cycles
   * - ``o_m_wlast``
     - known
   * - ``o_m_bready``
     - known, and 1 after 400 cycles
   * - ``o_apb_pready``
     - known, and 1 after 400 cycles
   * - ``o_apb_pslverr``
     - known, and 0 after 400 cycles
   * - ``o_irq``
     - known, and 0 after 400 cycles

The testbench then reads every register with a fixed reset value over APB
(``PARAMS``, ``JOB_CMD`` and ``INJ_CMD`` excepted) and compares each with
its reset value in the register map of the interface specification, with
``PSLVERR`` low. It also checks the access rules of the register block:

* reads of the unmapped addresses 0x0FC and 0x800 return 0 with ``PSLVERR``;
* a write to ``ID`` gives ``PSLVERR`` and leaves the value unchanged;
* ``RING_BASE_LO`` written with 0xDEAD_BEEF reads back 0xDEAD_B800;
* ``RING_BASE_HI`` written with 0x1234_56A5 and ``PSTRB`` = 0x1 reads back
  0x0000_00A5;
* ``WDOG_CYCLES`` written with 0x1234_5678 and ``PSTRB`` = 0x5 reads back
  0x0034_0078.

Each Icarus process is limited to 6 GB of address space (``GATE_MEMORY``) and
the simulation to one hour (``GATE_TIMEOUT``). Exceeding either fails the
target.

Decode check
************

The decode testbench is plain SystemVerilog without classes or DPI, so the
same file runs on the RTL and on the netlist. It also compiles in Icarus, but
a decode of the whole netlist there would take hours at the speed of the
reset check. Its expected
values come from the C reference model. A small generator built from the
model writes the user frames and, for each frame, the iterations used, the CRC
result and the overflow count of the bit-exact decoder as hex files, which the
testbench reads with ``$readmemh``. The generator fails when a frame does not
decode to its own bytes in the model, and the testbench fails when ``PARAMS``
differs from the build parameters the generator was given (the default build:
``NZ_MAX`` 4, ``LLR_W`` 7, ``SM_W`` 8, ``N_OUTER`` 8, ``WIN_LEN`` 32).

After a 16-cycle reset the testbench programs the block over APB as the
interface specification gives:

.. list-table:: Decode settings
   :header-rows: 1
   :widths: 30 70

   * - register
     - value
   * - ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_ENTRIES``
     - 0x0010_0000, 0, 4
   * - ``IRQ_ENABLE``
     - ``RECORD``
   * - ``JOB_CFG``, ``JOB_LLR``, ``JOB_COUNT``
     - M = 16, rate 1/2, early stopping, limit 8, id 0x5A, scale 16, erasure
       metric 40, 3 codewords, then ``JOB_CMD.PUSH``
   * - ``CTRL``
     - ``ENABLE`` and ``LOOPBACK``
   * - ``ENC_CTRL``
     - enabled, M = 16, rate 1/2, pulse count 2

It then offers three 940-byte user frames back to back on the user frame
input (model seeds 1000 to 1002). The encoder's stream feeds the decoder, the
ingest locks on the markers, and the DMA writes each frame and its status
record into an AXI4 memory model in the testbench, which takes a W beat only
for an accepted address and answers every burst with OKAY.

The testbench fails on any of these:

* a decoded byte that differs from the user byte sent, a frame byte missing,
  or any write outside the frame bytes and the status record of an entry;
* a status record that differs in any byte from the one the interface
  specification gives for the frame: ``SEQ`` 0 to 2, ``JOB`` 0x5A, ``MODE``
  0x20, ``ITERS`` as the model gives, ``ITER_LIMIT`` 8, ``OVF_COUNT`` 0,
  ``FLAGS`` 0x203 (``GOOD``, ``CRC_OK``, ``HAS_DATA``), ``LENGTH`` 940,
  ``ERASE`` 40, ``SCALE`` 16 and the reserved bytes 0;
* a record missing, or more than three;
* a burst outside the ring or its entry, an AW field other than the constants
  of the interface specification, or a misplaced ``WLAST``;
* ``o_tx_tvalid`` high in loopback, ``o_m_bready`` low or a valid output
  unknown out of reset;
* ``STATUS.SYNC`` not in LOCK within four frame periods of the first frame;
* after the last record, ``RING_WR_IDX``, ``NEXT_SEQ`` and ``OLDEST_SEQ``
  other than 3, ``JOB_STATUS`` other than the job ended by count,
  ``CNT_LOCK`` other than 1, ``CNT_LOCK_LOSS``, ``CNT_DROP_CW``,
  ``CNT_FAILED`` or ``CNT_ENC_LEN_ERR`` other than 0, ``CNT_GOOD``,
  ``CNT_RECORDS`` or ``CNT_ENC_FRAMES`` other than 3, ``IRQ_STATUS`` other
  than ``RECORD``, ``JOB_END`` and ``LOCK``, or ``o_irq`` not following it;
* 150,000 cycles passing (the cycle watchdog).

It prints its pass line only after every check. ``make gate-decode`` first runs
the testbench on the RTL, so a fault of the testbench shows up before the long
netlist build, and then on the rewritten netlist. Verilator builds the
netlist's C++ at ``-O0``, because gcc takes most of the build time at any
higher level, with ``GATE_JOBS`` (2) compile jobs. Flip-flops and macro
words start random (``+verilator+rand+reset+2``, seed 7). The netlist run is
limited to ``GATE_MEMORY`` and to ``GATE_DECODE_TIMEOUT`` (one hour).
``GATE_FRAMES`` and ``GATE_SEED`` choose other frames.

Results
*******

The netlist of these runs is the whole-block synthesis of the present RTL
(``make synth``), with the per-order sync thresholds, the split inner trees
and every earlier fix in it.

The decode was first run on the RTL and on the RTL with the interleaver
(``apz_ileave``) replaced by its own synthesized netlist, and then on the
netlist of the whole block. Times are wall-clock times on a shared machine
with the runs at the lowest priority, so the processor time was between a
quarter and the whole of them.

.. list-table:: Decode runs
   :header-rows: 1
   :widths: 28 72

   * - run
     - result
   * - ``make gate-decode-rtl``
     - pass. Lock in cycle 7,700, last record in cycle 17,418, pass line in
       cycle 17,664. Every frame decoded in 1 iteration, as the model gives,
       with ``FLAGS`` 0x203. Build 410 s at 0.8 GB, run 9 s.
   * - ``make gate-decode-unit GATE_UNIT=apz_ileave``
     - pass, same cycles and records as the RTL. The netlist of 93,003 cells
       (64 ``fakeregfile_128x64``) became 252,524 Yosys gates, 7,350 of them
       flip-flops (75 s, 1.2 GB). Build 430 s at 1.6 GB, run 37 s.
   * - ``make gate-decode``
     - RTL run as above (run 5 s), then the netlist of the whole block,
       455,570 cells (96 ``fakeram7_256x34``, 67 ``fakeregfile_128x64`` and
       44 ``fakeregfile_64x64``), became 1,161,442 Yosys gates, 55,041 of
       them flip-flops, in an 84 MB file (296 s, 5.7 GB). Verilator build 926 s at 6.2 GB, at
       low priority beside a CI run. A first build beside CI was stopped by
       the out-of-memory killer and was repeated from the same flattened
       netlist. Pass, same cycles and records as the RTL, 17,664 cycles in
       77 s (about 230 cycles a second).

.. list-table:: ``make gate`` on the full-size netlist
   :header-rows: 1
   :widths: 40 60

   * - item
     - result
   * - netlist
     - ``apz_scppm`` at full size, 455,570 cells, 79 MB
   * - compile (Icarus 13)
     - 66 s, 4.9 GB peak
   * - simulation
     - 563 cycles in 115 s, 1.7 GB peak
   * - control outputs, port levels, register accesses
     - pass. Every control output known in all 547 cycles out of reset,
       levels, values and errors as specified.

Limits
******

Verilator simulates two states, so on the netlist the decode shows the
function of the gates and not the propagation of unknown values. That is
checked only from reset, in Icarus. Both routes run with zero delay, and
timing is left to static timing analysis. The three clean frames pass their
CRC at the first iteration, so the gate-level decode runs one inner and one
outer pass per codeword. Later iterations, the error paths, the other PPM
orders and rate 2/3 are simulated on the RTL only.
