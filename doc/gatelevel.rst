Alpheratz-SCPPM gate-level checks
#################################

Two checks run on the synthesized netlist of ``apz_scppm``, outside CI and
after ``make synth``. ``make gate`` simulates the netlist in Icarus Verilog
from unknown initial values and checks that it leaves reset with every control
output known. ``make gate-decode`` runs four decode cases on the RTL and then
on the netlist in Verilator. Both take the netlist that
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
   * - ``fakeram7_256x256``, ``fakeram7_256x34``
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
   * - ``o_ap_tready`` (each of the four bits)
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

The testbench then reads the registers from ``ID`` to ``ENC_CTRL`` and the
error counters over APB and compares each with its reset value in the
register map of the interface specification, with ``PSLVERR`` low.
``PARAMS``, the write-only ``JOB_CMD`` and ``INJ_CMD``, ``JOB_ACCEPTED`` and
the aperture registers (``AP_CTRL`` to ``JOB_LLR_AP3``, ``AP_ABSENT_CNT0``
to ``AP_LATE_CNT3``) are not read. It also checks the access rules of the
register block:

* reads of the unmapped addresses 0x0FC and 0x800 return 0 with ``PSLVERR``;
* a write to ``ID`` gives ``PSLVERR`` and leaves the value unchanged;
* ``RING_BASE_LO`` written with 0xDEAD_BEEF reads back 0xDEAD_B800;
* ``RING_BASE_HI`` written with 0x1234_56A5 and ``PSTRB`` = 0x1 reads back
  0x0000_00A5;
* ``WDOG_CYCLES`` written with 0x1234_5678 and ``PSTRB`` = 0x5 reads back
  0x0034_0078.

Each Icarus process is limited to 12 GiB of address space (``GATE_MEMORY``) and
the simulation to one hour (``GATE_TIMEOUT``). Exceeding either fails the
target.

Decode check
************

The decode testbench is plain SystemVerilog without classes or DPI, so the
same file runs on the RTL and on the netlist. It also compiles in Icarus, but
a decode of the whole netlist there would take hours at the speed of the
reset check. Its expected values come from the C reference model. A small
generator built from the model writes three hex files for each case: the job
settings with the iterations used, the CRC result and the overflow count of
the bit-exact decoder for every frame, the input of the block (user frames for
the encoder, or received slot beats with their erasure masks), and the model's
decisions of the last outer pass of every frame. The testbench reads them at
run time, so one build runs every case (``+vectors=`` names the folder of a
case). It fails when a file is missing or holds another number of words than
its case gives, and when ``PARAMS`` differs from the build parameters the
generator was given (the default build: ``NZ_MAX`` 4, ``LLR_W`` 7, ``SM_W``
8, ``N_APERTURE`` 4, ``N_OUTER`` 8, ``WIN_LEN`` 32).

.. list-table:: Decode cases
   :header-rows: 1
   :widths: 10 34 56

   * - case
     - input and job
     - frames, as the model decodes them
   * - ``clean``
     - user frame input in loopback, M = 16, rate 1/2, pulse count 2, scale
       16, erasure metric 40
     - three clean frames, each passing its CRC at the first iteration
   * - ``noisy``
     - slot input, M = 16, rate 1/2, Poisson channel at Ks = 1.2 and
       Kb = 0.01 photons a slot, scale 38, erasure metric 10
     - a frame that passes after 5 iterations, a frame at Ks = 0.9 that runs
       to the limit of 8 and fails its CRC, a frame with every slot of symbol
       1,890 firing, which passes its CRC after 4 iterations but is reported
       failed for the overflow, and a frame that passes after 4 iterations
   * - ``m64``
     - slot input, M = 64, rate 2/3, Poisson channel at Ks = 2.5 and
       Kb = 0.001, erasure bursts of 24 slots starting in a beat with
       probability 4e-4, scale 63, erasure metric 20
     - two frames, each passing after 3 iterations
   * - ``m32``
     - user frame input in loopback, M = 32, rate 2/3, pulse count 2, scale
       16, erasure metric 40
     - two clean frames, each passing its CRC at the first iteration

Every job has the iteration limit 8, early stopping and the id 0x5A, and
takes as many codewords as its case has frames. The noisy frames keep clean
marker beats, so sync locks on every frame. Each frame is taken from the first
of the model seeds ``GATE_SEED`` + f, + f + 100, and so on (up to 8 tries) that
gives it the decode its case asks for, and the generator fails when none does.
The scales and erasure metrics of the noisy cases are the nominal ones of the
model for their Ks and Kb. ``GATE_CASES`` selects cases (default all four)
and ``GATE_SEED`` (1000) other frames. The vectors are written again before
every run.

After a 16-cycle reset the testbench programs the block over APB as the
interface specification gives:

.. list-table:: Decode settings
   :header-rows: 1
   :widths: 30 70

   * - register
     - value
   * - ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_ENTRIES``
     - 0x0010_0000, 0, 8
   * - ``IRQ_ENABLE``
     - ``RECORD``
   * - ``JOB_CFG``, ``JOB_LLR``, ``JOB_COUNT``
     - the job of the case, then ``JOB_CMD.PUSH``
   * - ``CTRL``
     - ``ENABLE``, and ``LOOPBACK`` for the user frame input
   * - ``ENC_CTRL``
     - for the user frame input only: enabled, the order and rate of the
       job, pulse count 2

In loopback the testbench then offers the user frames back to back (940
bytes at rate 1/2, 1,255 at rate 2/3), the encoder's stream feeds the
decoder, and the ingest locks on its markers. On the slot input it sends the
received beats of every frame on aperture 0, marker first, with the beat
number counting the beats sent, and drives ``i_ap_tvalid[0]`` low between
frames while more than two earlier codewords are without a record. The other
three apertures stay idle and ``AP_CTRL`` keeps its reset value, which
enables aperture 0 alone, so the combiner passes every beat in order. The
input is never back-pressured, so this keeps a channel buffer free at every
marker and no codeword is dropped. The DMA writes each frame and its
status record into an AXI4 memory model in the testbench, which takes a W
beat only for an accepted address and answers every burst with OKAY.

The testbench fails on any of these:

* a frame byte in the ring that differs from the model's decision, a frame
  byte missing, or any write outside the frame bytes and the status record of
  an entry;
* a status record that differs in any byte from the one the interface
  specification gives for the frame: ``SEQ`` in acceptance order, ``JOB``,
  ``MODE``, ``ITER_LIMIT``, ``ERASE`` and ``SCALE`` of the job, ``ITERS`` and
  ``OVF_COUNT`` as the model gives, ``FLAGS`` with ``HAS_DATA``, ``CRC_OK``
  for a passing CRC, ``OVERFLOW`` for an overflowed symbol and ``GOOD`` for
  both conditions met, ``LENGTH`` 940 or 1,255, and ``ABSENT`` and the
  reserved bytes 0;
* a record missing, or more records than frames;
* a burst outside the ring or its entry, an AW field other than the constants
  of the interface specification, or a misplaced ``WLAST``;
* ``o_tx_tvalid`` high, a bit of ``o_ap_tready`` low after the setup,
  ``o_m_bready`` low or a valid output unknown out of reset;
* ``STATUS.SYNC`` not in LOCK within four frame periods of the first frame;
* after the last record, ``RING_WR_IDX``, ``NEXT_SEQ``, ``OLDEST_SEQ`` and
  ``CNT_RECORDS`` other than the frame count, ``JOB_STATUS`` other than the
  job ended by count, ``STATUS`` other than LOCK and idle, ``CNT_LOCK`` other
  than 1, ``CNT_GOOD``, ``CNT_FAILED`` and ``CNT_OVF_CW`` other than the
  model's results give, ``CNT_ENC_FRAMES`` other than the frames encoded,
  any other error counter other than 0, ``IRQ_STATUS`` other than
  ``RECORD``, ``JOB_END`` and ``LOCK``, or ``o_irq`` not following it;
* the cycle watchdog of the case, (frames + 3) frame periods and 8,000 cycles
  for every iteration the model used.

It prints its pass line only after every check. ``make gate-decode`` first runs
the testbench on the RTL, so a fault of the testbench shows up before the long
netlist build, and then on the rewritten netlist. Each run goes through every
case, and the target fails after the last one when any case failed or printed
no pass line. Verilator builds the netlist's C++ at ``-O0``, because gcc takes
most of the build time at any higher level, with ``GATE_JOBS`` (2) compile
jobs. Flip-flops and macro words start random (``+verilator+rand+reset+2``,
seed 7). Each netlist run is limited to ``GATE_MEMORY`` and to
``GATE_DECODE_TIMEOUT`` (one hour).

Results
*******

Both checks ran on the whole-block netlist that ``make synth`` wrote for the
present RTL at four apertures: 652,947 cells, of them 36
``fakeram7_256x256``, 67 ``fakeregfile_128x64`` and 57
``fakeregfile_64x64``, in a 115 MB file. Times are wall-clock times on a
shared machine, beside other builds and layout flows, and memory is the peak
resident size that GNU time gives.

.. list-table:: ``make gate`` on the full-size netlist
   :header-rows: 1
   :widths: 40 60

   * - item
     - result
   * - compile (Icarus 13)
     - 64 s, 7.0 GB
   * - simulation
     - 563 cycles in 105 s, 2.4 GB
   * - control outputs, port levels, register accesses
     - pass. Every control output known in all 547 cycles out of reset,
       levels, values and errors as specified.

For ``make gate-decode`` the netlist became 1,615,870 Yosys cells, of them
the 160 macros and 83,358 flip-flops, in a 121 MB file (225 s, 8.2 GB). The
Verilator build of the netlist took 648 s at 8.7 GB. One ``make gate-decode``
made the RTL build, the rewrite and the netlist build and ran every case on
both, in 22 minutes.

.. list-table:: Decode runs (``make gate-decode``)
   :header-rows: 1
   :widths: 10 34 22 14 20

   * - case
     - records, as the model gives
     - cycles (lock, last record, pass line)
     - RTL run
     - netlist run
   * - ``clean``
     - 1, 1 and 1 iterations, ``FLAGS`` 0x203 each
     - 7,700, 17,418, 17,691
     - pass, 2.6 s
     - pass, 74.7 s
   * - ``noisy``
     - 5 iterations 0x203, 8 iterations 0x200, 4 iterations with
       ``OVF_COUNT`` 1 and 0x206, 4 iterations 0x203
     - 3,945, 31,217, 31,490
     - pass, 4.9 s
     - pass, 121.0 s
   * - ``m64``
     - 3 and 3 iterations, 0x203 each
     - 10,444, 32,691, 32,964
     - pass, 6.0 s
     - pass, 119.6 s
   * - ``m32``
     - 1 and 1 iterations, 0x203 each
     - 10,045, 19,093, 19,366
     - pass, 3.6 s
     - pass, 60.3 s

The netlist ran every case in the same cycles as the RTL, with the same
records, frame bytes and counters. Each netlist run used 49 MB. The four
netlist runs took 376 s for 101,511 cycles, about 270 cycles a second. The
speed depends on the load of the machine.

Release 1.0
===========

Both checks also passed on the netlist of the release 1.0 RTL, with one slot
input: 451,717 cells, of them 96 ``fakeram7_256x34``, 67
``fakeregfile_128x64`` and 44 ``fakeregfile_64x64``, in a 78 MB file.
``make gate`` compiled it in 115 s at 4.9 GB and simulated 563 cycles in 140
s at 1.7 GB, with every control output known in all 547 cycles out of reset.
For ``make gate-decode`` it became 1,150,640 Yosys gates, 55,056 of them
flip-flops, in an 83 MB file (352 s, 5.7 GB), and its Verilator build took
927 s at 6.2 GB. The four cases passed on the RTL and on the netlist in the
same cycles, 17,691 (``clean``), 31,423 (``noisy``), 32,897 (``m64``) and
19,366 (``m32``) to the pass line, and the four netlist runs took 395 s for
101,377 cycles.

An earlier version of the testbench, with the clean case alone, also ran on
the release 1.0 RTL with the interleaver (``apz_ileave``) replaced by its own
synthesized netlist (``make gate-decode-unit GATE_UNIT=apz_ileave``) and
passed in the same cycles and records as the RTL. That netlist of 93,003
cells (64 ``fakeregfile_128x64``) became 252,524 Yosys gates, 7,350 of them
flip-flops. This run was not repeated with the present cases.

Limits
******

Verilator simulates two states, so on the netlist the decode shows the
function of the gates and not the propagation of unknown values. That is
checked only from reset, in Icarus. Both routes run with zero delay, and
timing is left to static timing analysis. The netlist decodes at M = 16, 32
and 64, and of the error paths it runs only the iteration limit and the
overflow. M = 128, rate 1/2 at M = 32 and 64, rate 2/3 at M = 16, erasures at
M = 16, double-bit errors, the watchdog, aborts, resets in traffic, loss of
sync and AXI errors are simulated on the RTL only. The decode drives aperture
0 alone, so the combining of two or more apertures, their delays, skew,
absent and late beats, and the erasure spans of the other apertures are also
simulated on the RTL only.
