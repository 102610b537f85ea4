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
The RAM macros have no simulation models in the PDK that match their Liberty
pins, so the testbench has its own behavioral model of each macro used, with
the pins and widths of the macro's Liberty file.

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
control outputs for 400 cycles and then during the register reads below, and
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

The testbench then reads ``ID``, ``CTRL``, ``STATUS``, ``IRQ_STATUS``,
``IRQ_ENABLE``, ``JOB_CFG``, ``JOB_LLR``, ``JOB_COUNT``, ``JOB_STATUS``,
``NEXT_SEQ``, ``OLDEST_SEQ`` and ``SYNC_CFG`` over APB and compares each with
its reset value in the register map of the interface specification, with
``PSLVERR`` low.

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
     - 116 s, 4.5 GB peak
   * - simulation
     - 452 cycles in 156 s, 1.6 GB peak
   * - other control outputs, port levels, register reads
     - known in every cycle, levels and reset values as specified
   * - ``o_tx_tlast``, ``o_m_wlast``
     - unknown in every cycle after reset, so the check fails

``o_tx_tlast`` and ``o_m_wlast`` come from flip-flops without reset that are
loaded only with a beat (the encoder's output register and the DMA's W
register), so they stay unknown until the first transfer. The RTL
simulations do not show this, because Verilator starts every flip-flop at a
random 0 or 1.
