Alpheratz-SCPPM gate-level check
################################

The gate-level check simulates the synthesized netlist of ``apz_scppm`` in
Icarus Verilog from unknown initial values. It runs with ``make gate``,
outside CI, after ``make synth``, and takes the netlist that synthesis writes
for the default unit. ``GATE_NETLIST`` names another netlist. The target
fails when the netlist, a cell model or the pass line of the simulation is
missing.

Models
******

The standard cells use the ASAP7 Verilog models of the PDK with zero delay.
The PDK's Verilog models of the register-file macros do not have the pins of
their Liberty files, and its RAM models merge a written word with the old one
by OR. The testbench therefore has its own behavioral model of each macro
used, with the pins and widths of the macro's Liberty file.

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
macro unknown, because it may have written any of them.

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

Results
*******

.. list-table:: ``make gate`` on the full-size netlist
   :header-rows: 1
   :widths: 40 60

   * - item
     - result
   * - netlist
     - ``apz_scppm`` at full size, 420,077 cells, 71 MB
   * - compile (Icarus 13)
     - 74 s to 116 s with the machine's load, 4.5 GB peak
   * - simulation
     - 557 cycles in 125 s, 1.6 GB peak
   * - other control outputs, port levels, register accesses
     - known in every cycle, levels, values and errors as specified
   * - ``o_tx_tlast``, ``o_m_wlast``
     - unknown in every cycle after reset, so the check fails

``o_tx_tlast`` and ``o_m_wlast`` come from flip-flops without reset that are
loaded only with a beat (the encoder's output register and the DMA's W
register), so they stay unknown until the first transfer. The RTL
simulations do not show this, because Verilator starts every flip-flop at a
random 0 or 1. With a synchronous reset to 0 added to these two flip-flops in a
copy of the netlist, ``make gate`` passes.

The top-level testbench (test ``smoke``) has not been run on the netlist.
Verilator 5.052 was given the netlist, the PDK's combinational cell models and
a plain flip-flop model in place of the PDK's table-based one. Its front end
was stopped after 9 minutes with module inlining and after 21 minutes without
it, at 4.3 GB and before any C++ was written, in both cases in one
single-threaded pass. Such a run needs either a Verilator that handles a flat
netlist of this size or a netlist kept hierarchical by unit in synthesis.
