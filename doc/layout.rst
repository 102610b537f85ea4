Alpheratz-SCPPM layout
######################

Each unit is placed and routed on its own with the stock OpenROAD flow on
ASAP7, from one flow configuration (``syn/config.mk``) and one set of
constraints (``syn/constraints.sdc``). The whole block is synthesized and
timed but not laid out. A unit of up to 40,000 cells goes through whole. The
inner SISO, the outer SISO and the extrinsic memory are larger, so they go
through at a reduced build size or by their sub-modules.

Flow and constraints
********************

A plain ``make pnr`` lays out the block unit by unit. It runs the layouts
named in ``PNR_LAYOUTS`` of ``dv/mk/syn.mk`` one after another whatever the
job count, each with the variables given there, and each records its result
in ``build/syn/layouts``. A layout that fails does not stop the others. At
the end the target prints one line a layout and fails when any of them
failed or left no result. The 24 layouts with figures took about 15 hours
together on an 8-core machine with 24 GB (the sum of the run times in
Results), and the eight not yet run are not in that figure. The channel
store needs 17 GB. ``make pnr-layout-<name>`` runs one layout of the list.

``make pnr UNIT=<module> FLIST=<file list>`` runs the flow for one module to
the end in ``build/syn/<module>``, with the parameters and defines appended
to the folder name (``build/syn/apz_ileave_xbar_DATA_W_22``). ``PARAMS``
sets top-level parameters of the module, ``DEFINES`` sets build defines
(``APZ_N_OUTER=4``) and ``SDC`` selects other constraints. The flow reads
the RAM macros of the platform, so every RAM wrapper is laid out as it is
built.

========================  ===============================================
setting                   value
========================  ===============================================
clock ``i_clk``           1,876 ps (533 MHz)
input delay               560 ps maximum on ``i_clk``, 30 ps minimum on
                          ``i_clk_hold``, from a ``BUFx2_ASAP7_75t_R``
output delay              560 ps maximum on ``i_clk``, -10 ps minimum on
                          ``i_clk_hold``
output load               4 fF
clock uncertainty         50 ps setup and 20 ps hold on ``i_clk``, 60 ps
                          hold between ``i_clk_hold`` and ``i_clk``
register clock skew       40 ps at most from the reference pin
repair margin             10 ps setup and hold
repair buffer limit       50 % of the instances
core utilization          40 %, placement density 0.60
macro halo                2 um
channel store macros      in quads (``syn/macro_quads.tcl``)
channel store clock pin   middle of the lower edge (``syn/clock_pin.tcl``)
channel store clock tree  routed on M6 and M7 with double spacing on
                          every level, not obstruction-aware
channel store hold repair 45 ps past zero
setup corner (WC)         RVT SS libraries
hold corner (BC)          RVT FF libraries
========================  ===============================================

The maximum delays leave about 70 % of the period to the unit at each
boundary and refer to the ideal edge of ``i_clk``. The minimum delays model
a flop that sits right at the port of the neighbouring unit (30 ps of
clock-to-q at an input, 10 ps of hold time at an output). A chip clock tree
balances that flop with the unit's own registers, so it launches and
captures when they do, a latency that grows with the unit's own tree and
differs between the corners. A fixed minimum delay would fit the tree of
one unit only, and in a unit with a deep tree every port bit would need hold
buffers. The minimum delays are therefore given on a second clock,
``i_clk_hold``, defined on the same port, with the clock pin of one of the
unit's registers as their reference pin (the first by name that is not a
RAM macro). The timer adds that pin's propagated latency at each corner,
and before clock-tree synthesis the latency is zero. A reference pin on
``i_clk`` itself would not do, because a port delay takes one reference pin
for its minimum and maximum values alike. A unit without registers or a
clock port (the crossbar) times its ports on a virtual ``i_clk``.

The second clock carries the hold checks of the port paths and nothing
else. Its setup checks are false paths, it is stopped at every register and
macro clock pin but the reference pin, and the paths that it would launch
from the reference register or capture at its data pins are false paths.
Without the stop, every path between two registers would also be checked
across the two clocks, with the port allowance below.

Both sets of constraints (``syn/constraints.sdc`` and ``syn/internal.sdc``)
take the second clock, the minimum delays and the hold uncertainties from
``syn/hold_clock.tcl``. The flow reads a copy of the constraints in its
results folder, so they look for that file beside the original
(``SDC_FILE``). Other constraints that use it must therefore sit in
``syn/`` as well.

The setup uncertainty of 50 ps covers 30 ps of period jitter of the 533 MHz
source and 20 ps of on-chip variation between the launch and capture
branches of the tree, which the two library corners do not model. A hold
check compares one edge with itself, so it carries the variation alone. A
port path is checked against the reference register, which stands for the
whole tree of the unit, so its hold check carries another 40 ps for the skew
between the reference and the register that the port meets. The check after
the flow measures that skew on the routed tree. Each output drives 4 fF, a
few gate inputs of the neighbouring unit and a short wire.

The timing repair after clock-tree synthesis and after global routing aims
10 ps past zero slack (``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN``),
because it times on estimated wires and detailed routing moves a slack by a
few ps. A register that drives an output directly leaves the port about 62
ps after its clock at BC (clock-to-q and the port buffer), short of the 70
ps that the port allowance and the minimum output delay ask, and an input
that reaches a register through little logic is short in the same way. The
hold repair therefore buffers nearly every such port bit, once or twice, and
in a small unit that passes the fifth of the instances at which the repair
stops the flow (RSZ-0060). ``syn/repair_limit.tcl`` raises the limit to half
of the instances for both repairs.

Clock-tree synthesis stops on two clocks that share a net (CTS-0114) when it
finds the clock nets from the constraints, so ``syn/pre_cts.tcl`` names the
``i_clk`` net to it through the flow's ``PRE_CTS_TCL`` hook. Its options then
replace those of the flow, so the script passes on the buffer distance of the
flow (``CTS_BUF_DISTANCE``) and the options that a unit sets in
``APZ_CTS_ARGS``. Every other unit keeps the default tree.

Both corners are timed on the routed design with the parasitics the flow
extracts, and both setup and hold are checked at both.

Macros of the channel store
===========================

The channel store keeps each of its three buffers in 4 by 3 tiles of
``fakeram7_256x256`` (945 rows of four coded symbols), 36 macros in all. The
flow's macro placer would spread them in rows over the core, where leaf
wires of unequal length give the macro clock pins a spread of hundreds of
picoseconds. A register that writes a macro on a late branch then misses
hold by more than the repair can fix without crowding the macro pins.

``syn/macro_quads.tcl`` therefore places them itself, in quads of two
columns that face a shared channel of 12 um, with the upper macro of each
column flipped, so that the four clock pins of a quad lie within a few
microns of one another and the clock tree needs one short leaf a quad. The
quads form an array in the middle of the core, and the script takes the
column count whose array is nearest a square of those that fit the core. The
nine quads of the channel store at 40 % utilization form an array of 5 by 2
quads. The script stops the flow when no arrangement fits.

Each quad holds the four row tiles of one tile column of one buffer, so the
row select of a read bit is made in the channel of its quad, which all four
macros face with their pins. The quads are filled by tile column and then by
buffer, and the upper row of the array is filled from right to left, so the
three quads of a tile column stand side by side (the place at the left end
of the upper row stays empty). The buffer select and the write data of a bit
therefore stay within three neighbouring quads, and the raw macro outputs
stay in their own quad. Over a macro the only horizontal routing layer is
M6, because the macros block M1 to M4 and M5 and M7 run vertically, and it
cannot carry the raw outputs of many tiles across the array.

The registers of the channel store lie around and between the quads over
the whole die, so its clock tree is as wide as the die, and its latency is
paid in full by the maximum port delays, which refer to the ideal edge.
``syn/clock_pin.tcl`` fixes ``i_clk`` in the middle of the lower edge before
the other pins are placed (``IO_CONSTRAINTS``), nearest the roots of the
register and macro trees in the middle of the array, where the pin placer
would put it anywhere along the edges. The clock is routed on M6 and M7 (``MIN_CLK_ROUTING_LAYER``), which
cross the macros because these block M1 to M4 alone, and whose resistance is
about a quarter of that of the lower layers. The wire estimates of the flow
take the clock wires from those two layers (``syn/clock_rc.tcl`` through
``LAYER_PARASITICS_FILE``), so clock-tree synthesis and the repairs before
global routing see the wires that the router will lay. Every level of the
tree keeps double spacing (``-apply_ndr full``), because the wires over the
macro array share M6 with the read data of the tiles. The tree buffers stand
at the distance that clock-tree synthesis chooses itself, which gave the
narrowest spread of the options tried (Results), and it places them without
regard to the macros (``-no_obstruction_aware``), leaving them to detailed
placement. The hold repair of the channel store aims 45 ps past zero
(``HOLD_SLACK_MARGIN``), because detailed routing took about 35 ps from the
hold slack at the write-data pins of its macros. Branches that bend around the macros reach the
registers in the channels late, and the skew that they add is larger than
the few microns that detailed placement moves a buffer.

Routing of the crossbar
=======================

The crossbar ``apz_ileave_xbar`` has no register and is built almost
entirely from wide and-or cells (``AO22x1``, ``AO221x1``, ``AO32x1``) on a
small core. In its layout at the width of the write crossbars (``make
pnr-layout-ileave_xbar_data``, Results) the first pass of the detailed
router leaves about one violation a cell, most of them end-of-line keep-out
and shorts and most on M2, and the router clears them in nine passes (5,735,
2,034, 2,031, 150, 4, 3, 1, 1 and 0 violations). Detailed routing takes 28
of the 34 minutes of the flow, longer than the whole flow of units several
times its size.

Check after the flow
====================

After the flow, ``syn/pnr_check.tcl`` reads its reports and times the routed
design once more at each corner, because the finish report gives only the
worst slack over both corners. It first checks that the slow corner (WC) is
timed on the SS libraries and the fast corner (BC) on the FF libraries. An
endpoint that is checked on both clocks is counted once. The check finds the
reference pin by the rule of the constraints and takes the skew allowance as
the difference of the two hold uncertainties, both from
``syn/hold_clock.tcl``. It prints one line a figure and writes them to
``pnr_check.txt`` in the flow's reports. ``make pnr-check`` with the same
variables runs the check alone on an existing flow output. ``make pnr``
fails when any of these holds:

- a signal net with two or more pins has no wires, or the last global route
  has overflow,
- the detailed router ends with a violation, or its DRC report lists one or
  has text that does not parse,
- the worst setup or hold slack at WC or at BC is negative,
- the worst slacks of the finish report differ by more than 1 ps from the
  worst of the two corners timed by the check,
- the clock of a register arrives more than 40 ps before or after that of
  the reference pin at WC or at BC (early arrivals compared with each other,
  and late arrivals likewise),
- the reference pin is not the one the flow's final constraints name, or a
  hold path of ``i_clk_hold`` starts or ends at a register,
- a clock of the final constraints has a period other than 1,876 ps, or the
  clocks are not ``i_clk`` and, in a unit with registers, ``i_clk_hold`` (a
  unit without a clock port, such as the crossbar, times its ports on a
  virtual ``i_clk``),
- a port other than the clock lacks a minimum or a maximum delay on either
  edge, or ``check_setup`` reports an unclocked register, an unconstrained
  endpoint, a port without a delay or a loop,
- the final constraints contain a command other than those of the
  constraints files, or a timing exception other than the setup false paths
  of ``i_clk_hold``, its stops at clock pins and its hold false paths
  through the pins of the reference register,
- a driver of a net with a load has no parasitics from the extracted SPEF,
- the layout is older than a file the flow read (the configuration, the
  constraints, ``syn/hold_clock.tcl``, a hook script or an RTL file), so it
  must be removed and made again,
- a report, a section of the finish report, a figure or the clock arrival
  at a register or macro is missing, or a line of a section read by the
  check does not parse.

The ASAP7 LEF files carry no antenna rules, so antenna violations are
neither reported nor checked, and no connectivity check is made beyond nets
without wires.

At each corner the check prints the clock arrival of the reference pin, the
range over the registers and their largest difference from the reference,
and the range over the macros, which are not held to the 40 ps.

Units past 40,000 cells
***********************

Three units are too large to lay out whole in the time and memory the flow
needs (about 18 GB at 60,000 cells). Each is taken through at a smaller size
or by its sub-modules at the parameters of their instances, as listed below.
The super-gamma and extrinsic trees of the inner SISO are each split into
lane groups and a join that are laid out alone, and its lane datapath is
built from four lane groups.

================  =========  ======================================================
unit              cells      laid out as
================  =========  ======================================================
Outer SISO        63,611     the whole unit at four engines
                             (``DEFINES=APZ_N_OUTER=4``, inside the supported
                             range), which keeps the engine datapath
                             and all of the control, and the state-metric
                             recursion ``apz_outer_recursion`` alone
Inner SISO        368,683    every distinct sub-module alone: the recursion
                             ``apz_inner_rec``, the LLR front ``apz_inner_prep``,
                             the control ``apz_inner_ctrl``, the channel fetch
                             ``apz_inner_fetch``, the window store
                             ``apz_inner_wstore`` (``PARAMS="DELAY 13"``), the
                             boundary store ``apz_inner_bstore``, the four lane
                             groups of the lane datapath (``apz_inner_lanegroup``
                             with ``PARAMS="GROUP 0"`` to ``"GROUP 3"``), the lane
                             group and join of the super-gamma tree
                             (``apz_inner_sggroup``, ``apz_inner_sgjoin``) and the
                             four lane groups and the join of the extrinsic tree
                             (``apz_inner_extgroup`` with ``GROUP`` 0 to 3,
                             ``apz_inner_extjoin``)
Extrinsic memory  92,607     one bank ``apz_ileave_wbuf`` with its two
                             register-file macros and the write buffer in front
                             of them, of which the unit has 32, the address
                             generator ``apz_ileave_qpp``, and the crossbar
                             ``apz_ileave_xbar`` at the widths of its address
                             and data instances (``PARAMS="DATA_W 10"`` and
                             ``"DATA_W 22"``)
================  =========  ======================================================

The logic that these units hold outside their sub-modules is not laid out
alone. In the inner SISO these are the pipeline registers between the
sub-modules and the 226 prior and half-flag delay registers of each lane
datapath (about 29,800 generic Yosys gates with the window store and the
boundary store, about 3,400 without them). In the extrinsic memory they are
its own registers and address split, the lane position decoders
``apz_ileave_lanes`` and the 64 SECDED coders (about 19,600 gates). That
logic is synthesized and timed with the whole block (``make synth``).

Every sub-module but the extrinsic join is timed with the unit constraints
(``syn/constraints.sdc``), which give its ports the same budget as a unit
boundary. Inside the enclosing unit its ports face registers or short logic,
so these figures are conservative. ``syn/internal.sdc`` holds the budget of a
port that faces a register of the enclosing unit directly.

The extrinsic join is timed with ``SDC=syn/internal.sdc``, because every
one of its inputs comes straight from a register of the inner SISO: the
level-3 registers of the four lane groups, the prior, valid and half flags
delayed to the tree, and the mode register of the control. Its extrinsics
leave from a register, and its valid output is decoded in a few gates from
its own flags and the mode register. With the unit constraints, the path
from ``i_mode`` to ``o_valid`` would be given two boundary budgets that it
does not have inside the SISO.

Lane groups of the lane datapath
================================

The lane datapath ``apz_inner_lanes`` synthesizes to 77,004 cells with four
apertures. Nearly all of it is the work of the 128 edges of its 64 lanes:
the pair and span compares, the erasure sum selected by the mask of spans
that hold the slot, the saturating add of the pair metric and the gamma
adder. It is built from four lane groups ``apz_inner_lanegroup``, one for
each 16 lanes, and each group holds its lanes, its segment select and its
prior sums. The datapath itself keeps only the delay of the priors and of
the half flag, 226 registers that every group reads.

The groups differ in constants alone: the lane numbers that fix the edge
slots, the segment that the group reads at M = 16 and M = 32, and the word
bits 4 and 5 that its prior sums add. Group 3 reads segment 3, 1 or 0 by
mode and adds both bits, so it is the largest group and has the longest
prior sum. Each group is laid out alone (``make pnr UNIT=apz_inner_lanegroup
FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 3" SYN_CORES=4`` and likewise for the
others).

The builds below were synthesized with ``make synth
FLIST=rtl/apz_inner_siso.f SYN_CORES=1`` and the unit, build defines
(``DEFINES``) or parameters (``PARAMS``) listed, and timed as in Synthesis
of the units. The first three rows are of the whole module that the split
replaced, which is proved equivalent to it (Results, Equivalence proofs).

=================================================  ======  ================  =============
build                                              cells   worst slack (ps)  register to
                                                                             register (ps)
=================================================  ======  ================  =============
``apz_inner_lanes``                                77,290  +345.3            +821.4
``apz_inner_lanes``, ``APZ_NZ_MAX=2``              73,278  +315.6            +792.4
``apz_inner_lanes``, ``APZ_NZ_MAX=2 APZ_LLR_W=5``  73,874  +478.7            +968.6
``apz_inner_lanes`` built from lane groups         77,004  +333.0            +796.4
``apz_inner_lanegroup``, ``GROUP 0``               18,712  +512.2            +1,002.5
``apz_inner_lanegroup``, ``GROUP 1``               19,476  +404.9            +957.7
``apz_inner_lanegroup``, ``GROUP 2``               19,947  +431.8            +961.2
``apz_inner_lanegroup``, ``GROUP 3``               20,133  +402.7            +953.1
=================================================  ======  ================  =============

No supported build define brings the datapath near 40,000 cells. The four
apertures and the 16-entry erasure table are fixed in the package, and the
narrowest pair select and prior sums (``APZ_NZ_MAX=2``, ``APZ_LLR_W=5``)
save at most 4,012 cells. In every build the worst path runs from
``i_mode`` through the segment and prior select into a register of the
prior sums (``psum3_r``), and so does the worst path between registers,
from the prior delay. The ten worst endpoints of every build are registers
of the prior sums, but for two slot compares (``match1_r``, +355.5 ps) in
the datapath built from lane groups.

The worst slack of the datapath built from lane groups is 69.7 ps below that
of group 3 alone, where ``i_mode`` drives one group instead of four. The
layout of a group times every path of its lanes, but not the load of the
shared inputs over the four groups, which is timed only in the synthesis of
the whole datapath and of the whole block. The four groups synthesized alone
come to 78,268 cells, 1,264 more than the datapath built from them.

Synthesis of the units
**********************

Each unit is also synthesized alone with ``make synth UNIT=<module>
FLIST=<file list> SYN_CORES=1`` and timed at the slow corner at 1,876 ps
with the unit constraints, before placement. The file lists are those of the
layout runs (Results), with ``rtl/apz_frontend.f`` for the compressor, the
ingest and the channel store, ``rtl/apz_dma.f`` for the DMA,
``rtl/apz_iterctl.f`` for the iteration controller and the unit's own list
for the SISOs and the extrinsic memory. The cells are the total of the
synthesis report, macros included, and the slack is the worst setup slack
after the design repair that ``syn/sta.tcl`` runs ahead of timing. The run
time is the wall time of ``make synth`` and the peak memory the largest
resident size of any of its steps, both from GNU time (``time -v``). Each
run used one thread under ``nice -n 10``. The three largest units ran one
after another, and the others ran beside them, with layout flows and
testbench builds on the shared 8-core machine. The ingest and the channel
store were run again on the present RTL with the default two threads and
without ``nice``.

==================  =======  ======  =================  =================  =======  =======
unit                cells    macros  worst slack (ps)   register to        minutes  peak GB
                                                        register (ps)
==================  =======  ======  =================  =================  =======  =======
``apz_jobmgr``      2,122    0       +579.6             +1,215.6           0.2      0.3
``apz_regs``        8,363    0       +287.3             +1,268.8           0.5      0.3
``apz_pstat``       30,275   0       +387.6             +711.1             1.3      0.4
``apz_ingest``      12,233   0       +464.3             +932.8             0.6      0.3
``apz_chstore``     35,381   36      +480.4             +538.3             1.3      0.4
``apz_combine``     19,737   8       +461.4             +792.7             0.7      0.4
``apz_dma``         9,403    0       +423.7             +1,076.4           0.4      0.3
``apz_encoder``     8,114    8       +337.9             +337.9             0.4      0.3
``apz_iterctl``     20,056   12      +225.6             +475.6             0.9      0.4
``apz_outer_siso``  63,611   19      +436.3             +436.3             3.3      0.6
``apz_ileave``      92,607   64      +173.8             +287.1             4.5      0.6
``apz_inner_siso``  368,683  13      +241.7             +241.7             18.3     3.0
==================  =======  ======  =================  =================  =======  =======

Every unit meets timing. The inner SISO's worst path runs between registers,
from ``fwd_j[5]`` into the forward recursion
(``g_alpha[3].u_rec.o_metric[0]``). Its extrinsic write valid
``o_il_wr_valid`` decodes M = 128 from a flag that the control keeps beside
the mode register (``u_ctrl.m128_r``), because a path from the mode register
through the buffer tree that carries the mode over the whole SISO does not
fit in the output delay.

The extrinsic memory's worst path runs from the input ``i_ol_rd_step[0]``
into a register of the address generator (``u_qpp.g_engine[1].pi_r``). The
outer SISO's worst path runs between the backward recursions of two engines,
from ``g_engine[2].u_engine.u_beta.first_r`` to
``g_engine[3].u_engine.u_beta.o_metric[12]``. The iteration controller's
worst path runs from the input ``i_wdog_cycles[1]`` through a chain of 24
cells to the descriptor register ``o_out_desc[75]``. The register block's
worst path runs from the APB address (``i_apb_paddr``) through the address
decode to ``o_apb_pslverr``.

The worst path of the encoder starts and ends at one write-data register
(``u_coder.o_wr_data[3]``). Its output reaches 128 write-data pins of the
register-file macros, because the RAM wrapper repeats the write data in
every lane of a packed macro word, and it takes 1,131 ps from the clock
before placement. The channel store's worst path runs from ``i_cw_start``
through the free flags to ``o_buf_free``, and its worst path between registers
from the registered symbol (``in_sym_r``) through the check-bit encoder to the
gathered code word ``code_r[2][0]``.

The recursions were timed alone, ``apz_inner_rec`` with the constraints of
an internal block (``make synth UNIT=apz_inner_rec
FLIST=rtl/apz_inner_siso.f SDC=syn/internal.sdc``) and
``apz_outer_recursion`` with the unit constraints (``make synth
UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f``). Their worst slacks
are +588.1 ps (725 cells) and +545.6 ps (1,905 cells).

Results
*******

The units and sub-modules below were laid out with the present constraints
and flow configuration (Flow and constraints), on the present RTL. The rows
of the crossbar were checked by the present check. The other rows were
checked before the check also read the clocks, port delays and timing
exceptions of the final constraints, the parasitic annotation and the age of
the layout, and were not laid out again since. The lane groups 0 to 2 of the
lane datapath and 1 to 3 of the extrinsic tree, the window store and the
boundary store are in the list of ``make pnr`` and have not been laid out.
The figures are those printed by the check. The cell counts are those of
synthesis and of the routed design, which adds buffers, tap cells and the
hold repair, macros included. Slacks are in ps. The skew is the largest
difference between the clock arrival at a register and at the reference pin,
and the hold buffers are those that the repair added after clock-tree
synthesis and after global routing together. Every unit listed had every net
routed, no global route overflow and no router violation, and no endpoint
failed at either corner. The run time is the wall time of the flow on the
shared 8-core machine, with other work running, and the peak memory is the
largest resident size of any step, both as measured by GNU time (``time
-v``) around ``make pnr``.

============================  ===========  ===============  ========  ========  =======  =======  ========  ========  =======  ===  =======  =======
unit                          size as run  cells            setup WC  setup BC  hold WC  hold BC  skew WC   skew BC   hold     DRC  minutes  peak GB
                                                                                                                      buffers
============================  ===========  ===============  ========  ========  =======  =======  ========  ========  =======  ===  =======  =======
``apz_jobmgr``                whole        2,122 / 3,011    +512.6    +614.9    +42.5    +5.4     +2.8      +2.6      518      0    7        1.7
``apz_regs``                  whole        8,363 / 9,711    +180.1    +449.3    +39.7    +4.6     -12.9     -8.6      533      0    24       3.3
``apz_combine``               whole        19,737 / 23,061  +357.2    +575.2    +41.5    +4.2     -15.2     -11.3     1,381    0    32       8.4
``apz_encoder``               whole        8,114 / 9,463    +118.6    +599.5    +67.5    +10.3    +13.3     +12.3     460      0    24       4.1
``apz_iterctl``               whole        20,056 / 23,963  +165.4    +467.4    +70.0    +11.2    +29.3     +26.9     1,731    0    35       10.6
``apz_dma``                   whole        9,403 / 10,911   +261.7    +496.0    +51.4    +4.8     +16.2     +11.9     714      0    30       6.3
``apz_pstat``                 whole        30,275 / 32,904  +387.2    +869.2    +48.3    +3.9     -20.6     +14.4     2,090    0    78       10.1
``apz_ingest``                whole        12,233 / 15,496  +316.1    +525.7    +35.2    +0.7     -17.8     -13.7     1,808    0    20       5.6
``apz_inner_rec``             sub-module   725 / 889        +91.7     +547.1    +69.8    +8.7     -0.2      -0.1      16       0    5        1.2
``apz_inner_prep``            sub-module   5,662 / 7,290    +552.8    +948.2    +41.4    +3.7     -6.2      -5.5      707      0    17       3.0
``apz_inner_fetch``           sub-module   32,415 / 33,340  +95.1     +578.3    +44.8    +3.3     -12.5     -8.8      72       0    67       12.3
``apz_inner_ctrl``            sub-module   2,080 / 3,269    +437.4    +584.6    +44.5    +3.8     -5.0      -4.5      661      0    16       1.7
``apz_inner_lanegroup``       group 3      20,133 / 21,579  +294.1    +803.4    +40.4    +8.2     +11.5     +9.8      956      0    36       6.8
``apz_inner_sggroup``         sub-module   9,571 / 10,853   +288.7    +832.5    +53.2    +7.6     -5.1      +4.5      458      0    9        3.9
``apz_inner_sgjoin``          sub-module   7,268 / 8,853    +313.6    +593.3    +42.7    +5.1     +8.0      +6.8      954      0    18       2.8
``apz_inner_extgroup``        group 0      22,277 / 23,744  +319.0    +852.2    +49.5    +8.7     -19.5     -13.5     771      0    22       7.3
``apz_inner_extjoin``         sub-module   25,404 / 29,396  +326.8    +1,024.0  +38.4    +2.5     +23.3     +15.6     2,894    0    105      8.9
``apz_outer_siso``            4 engines    33,895 / 38,130  +64.8     +969.0    +37.0    +4.2     +28.9     +18.5     2,077    0    73       12.8
``apz_outer_recursion``       sub-module   1,905 / 2,599    +198.8    +961.0    +61.0    +9.6     +5.8      +5.1      428      0    16       3.5
``apz_ileave_wbuf``           sub-module   1,495 / 1,966    +310.6    +812.0    +52.7    +1.3     +5.6      -0.7      89       0    9        1.8
``apz_ileave_xbar``           DATA_W 10    2,717 / 3,142    +68.7     +417.7    +155.3   +69.7    none      none      0        0    22       4.0
``apz_ileave_xbar``           DATA_W 22    5,104 / 5,702    +50.2     +404.3    +155.3   +70.4    none      none      0        0    34       2.8
``apz_ileave_qpp``            sub-module   10,380 / 10,221  +144.7    +431.1    +61.4    +9.4     +4.9      +4.3      0        0    13       4.0
============================  ===========  ===============  ========  ========  =======  =======  ========  ========  =======  ===  =======  =======

Each row was measured by ``make pnr UNIT=<unit> FLIST=<list>`` from the top
of the tree, with ``SYN_CORES=6`` for the iteration controller, ``SYN_CORES=4``
for the lane groups and the other units from 10,000 cells up and the default
of 2 below, and with the unit constraints. The iteration controller's hold
repair aims 20 ps past zero (``syn/config.mk``), because its detailed routing
took 10.3 ps from a hold slack repaired to 10 ps. The file list is ``rtl/apz_ctrl.f``
for the job manager and the register block, ``rtl/apz_frontend.f`` for
the compressor and the ingest, ``rtl/apz_inner_siso.f`` for
the sub-modules of the inner SISO, ``rtl/apz_outer_siso.f`` for the outer
recursion, ``rtl/apz_ileave.f`` for those of the extrinsic memory, and the
unit's own list (``rtl/apz_combine.f``, ``rtl/apz_encoder.f``,
``rtl/apz_iterctl.f``, ``rtl/apz_dma.f``) for the others. The DMA's flow was
stopped after its global route to free memory and resumed from there. The
join of the extrinsic tree ran with ``SDC=syn/internal.sdc`` and ``SYN_CORES=4``
(Units past 40,000 cells), and the channel fetch with ``SYN_CORES=8`` and no
other flow beside it, because its detailed routing takes 12 GB. The outer SISO
ran with ``DEFINES=APZ_N_OUTER=4`` and ``SYN_CORES=6``. The lane group ran
with ``PARAMS="GROUP 3"`` (Lane groups of the lane datapath), the extrinsic
lane group at its default ``GROUP`` of 0, and the crossbar with ``PARAMS="DATA_W
10"`` and ``PARAMS="DATA_W 22"`` by ``make pnr-layout-ileave_xbar_addr`` and
``make pnr-layout-ileave_xbar_data``. The variables of every layout of the
list are those of ``PNR_LAYOUTS``.

The channel store does not close in six attempts (``make pnr
UNIT=apz_chstore FLIST=rtl/apz_frontend.f SYN_CORES=6``). The first ran on
the RTL before the ready offer was registered (32,559 cells of synthesis),
with the flow's own clock pin placement and clock tree. Clock-tree synthesis
balanced the registers with the 36 macros, so that the clock reached a
record register about 1,090 ps after the edge at WC, and the repair after it
left 534 endpoints short of setup at WC, the worst by 531.6 ps at the output
``o_rdy_desc``, and hold short by up to 44.2 ps at ``o_rd_sym``. The second
ran on the RTL before the channel store took the ingest's discard straight
(one more input to ``o_buf_free``), with the clock pin and clock tree that Flow and
constraints gives. After clock-tree synthesis and its repair no endpoint
missed setup (worst slack +91.5 ps at WC on the placement estimate), and the
hold repair met its margin with 1,259 buffers at 947 endpoints. The
registers' clock arrived 413.8 to 517.0 ps after the edge at WC, and the
largest difference from the reference register (442.5 to 461.6 ps) was
+55.8 ps at WC and +39.5 ps at BC, past the 40 ps that the check allows.
These skew figures were read from the clock-tree database of the second
attempt by a script outside the repository that applies the check's
reference and arrival rules. In both attempts global routing had overflow
and was still in its extra iterations when the flow was stopped, so neither
has routed figures.

A third attempt ran on the RTL with the record slots for discarded codewords,
before the flags of the last reservation (35,300 cells of synthesis), with
the same settings. After clock-tree synthesis no endpoint missed setup (worst
slack +28.1 ps at WC on the placement estimate) and the hold repair added
1,701 buffers. The clock-tree report gives register clock arrivals of 431.2
to 570.5 ps at WC against 491.3 ps at the reference register, so the skew
would again miss the check. Global routing reported overflow at 10,759
gcells (15,106 tracks, 89 % of it on M6 over the macros, the only horizontal
layer there) after five extra iterations and 14,230 tracks after ten, and
the flow was stopped there after 89 minutes. The overflow comes from the read
data of the macros, which crossed other quads on M6 to reach their row
select, because the quads mixed the tile columns of the buffers.

The fourth attempt ran on the present RTL (35,381 cells of synthesis) with
each quad holding one tile column of one buffer (Macros of the channel
store). Global routing had no overflow, and detailed routing left no
violation, with every one of the 54,120 nets routed (73,854 standard cells
and the 36 macros). Setup was met at both corners (+79.0 ps at WC at a read
data register, +540.4 ps at BC at ``o_buf_free``) and hold at WC (+24.0 ps),
after 2,660 hold buffers. At BC, 506 endpoints missed hold, the worst by
25.3 ps (total -4,336.3 ps), all at write-data pins of the macros. The
register clock arrived 416.9 to 556.2 ps after the edge at WC against 443.8
to 468.0 ps at the reference register, a largest difference of +88.2 ps at
WC and +66.1 ps at BC at a read hold register of the macro tiles, past the
40 ps of the check. The flow took 112 minutes at a peak of 16.9 GB, beside
the synthesis of the whole block.

A fifth run of the same RTL and settings from a clean checkout gave the same
figures to the picosecond (2 hours 58 minutes at a peak of 16.6 GB, beside
other flows). On the placement estimate after clock-tree synthesis, the
register clock arrived 427.1 to 558.8 ps at WC against 492.8 to 514.0 ps at
the reference register, a largest difference of -65.7 ps. After routing the
registers kept nearly the same range while the reference register, which
sits with the record registers at the upper edge away from the macros,
arrived about 47 ps earlier, so the largest difference moved to the late
side. The tree is built and balanced on estimates without coupling, and the
clock wires over the macro array share M6 with the read data of the tiles.

Clock-tree synthesis alone was then run on that placement with other
options, each followed by the detailed placement of the flow and timed on
the placement estimate by the rule of the check (a study run outside the
flow, whose scripts are not kept). The largest differences from the
reference register at WC were:

====================================================  ==================
tree options                                          difference at WC
====================================================  ==================
buffers 150 um apart, not obstruction-aware (flow)    -68.9 to +44.8 ps
the same, obstruction-aware                           -42.8 to +78.5 ps
the same as the flow, sink clusters of 10 in 25 um    -65.7 to +67.8 ps
the same as the flow, one tree for macros and flops   -56.4 to +274.5 ps
buffers 100 um apart, not obstruction-aware           -59.8 to +45.3 ps
buffers 60 um apart, not obstruction-aware            -46.1 to +46.3 ps
buffer distance of the tool, not obstruction-aware    -44.9 to +41.2 ps
the same, obstruction-aware                           -33.5 to +91.8 ps
the same, sink clusters of 30 in 60 um                -75.7 to +138.5 ps
the same, sink clusters of 10 in 50 um, two levels    -30.2 to +149.7 ps
the same, sink buffer capacitance derated to 0.5      -53.1 to +113.5 ps
the same, cluster unbalance ratio 0.3                 -49.0 to +130.1 ps
====================================================  ==================

The spread comes from the last levels of the tree, where a branch buffer
drives 2 to 23 leaf buffers over up to 60 um and its delay varies by about
20 ps with that load.

The sixth attempt used the buffer distance of the tool, double spacing on
every level of the tree and a hold repair aimed 45 ps past zero, from the
placement of the fifth, which these settings do not change. Global routing
had no overflow, and detailed routing left no violation, with every one of
the 60,194 nets routed (79,918 standard cells and the 36 macros, after 8,599
hold buffers). Setup was met at both corners (+100.5 ps at WC at
``o_rd_sym[286]``, +471.8 ps at BC at ``o_buf_free``) and hold at both
corners (+56.8 ps at WC, +4.6 ps at BC at a write-data pin of a macro). The
register clock arrived 586.4 to 735.7 ps after the edge at WC against 620.9
to 645.4 ps at the reference register, a largest difference of +90.3 ps at
WC and +63.4 ps at BC, again at a read hold register of the macro tiles, so
the skew check still fails. The check also found 284 drivers of loaded nets
without parasitics in the extracted SPEF, which were not examined. The flow
took 3 hours 3 minutes from the placement at a peak of 17.2 GB, beside small
flows. The settings of this attempt are those of ``syn/config.mk``.

The crossbar has no register and no clock port, so its port delays are on
a virtual ``i_clk`` and it has no skew. It is laid out at the widths of its
instances in the extrinsic memory, the 10-bit bank addresses of the read
crossbars and the 22-bit address and code words of the write crossbars. An
earlier layout at its default width of 8, which no instance has, met timing
by 13.3 ps. At a width of 10 the flow missed setup at WC by 1.8 ps, on the
path from a bank input (``i_bank``) to ``o_conflict``, which took the borrow
chain of a subtract for each bank. The flag is now formed by a balanced tree
of lane pairs that carry one hit and two hits, proved equivalent to the
subtract by eqy (Equivalence proofs), and the worst path still ends at
``o_conflict``. The flag feeds only simulation assertions of the extrinsic
memory, so the netlist of the whole block does not hold it.

The worst hold slack at BC of the extrinsic memory bank is at a read
address pin of a register-file macro, on a path from a register.

The aperture combiner is laid out at four apertures with eight
``fakeregfile_64x64`` skew-buffer macros, and its worst hold slack at BC is
at a write-data pin of one of them.

The worst setup slack of the encoder is at a write-data pin of one of its
register-file macros, at the end of a chain of 14 buffers that placement
built for the 128 pins that one write-data register drives.

The worst setup slack of the channel fetch is at WC at a symbol output
(``o_sym[460]``), and that of the outer SISO at a forward state metric of one
engine (``g_engine[1].u_engine.u_alpha.o_metric[5]``).

The worst setup path of the lane group runs from ``i_mode`` through the
segment and prior select into a register of the prior sums (``psum3_r``),
as in its synthesis.

Equivalence proofs
==================

Two cleanups of the DMA, the split of the lane datapath and the conflict
tree of the crossbar are proved equivalent to the text before them with eqy,
and the iteration controller text of commit ``7a4f937`` to the present text.
Both sides were read by ``read_slang`` and prepared with ``prep`` and
``memory_map`` (the crossbar, which has no memory, with ``prep`` alone), and
every partition was proved with the SymbiYosys strategy (``smtbmc`` with
Yices in prove mode, k-induction of depth 5, or depth 1 for the crossbar,
which has no state):

==========================  ============================================  ==========  ==========
change                      design as read                                partitions  result
==========================  ============================================  ==========  ==========
one DMA response pair       ``apz_dma_resp`` with ``-D SYNTHESIS``        128         equivalent
DMA error event             ``apz_dma`` flattened, with ``-D SYNTHESIS``  1,844       equivalent
controller of ``7a4f937``   ``apz_iterctl`` with ``-D SYNTHESIS``         377         equivalent
lane datapath split         ``apz_inner_lanes`` with ``-D SYNTHESIS``     2,689       equivalent
crossbar conflict tree      ``apz_ileave_xbar``, ``DATA_W`` 22            289         equivalent
the same, widest build      ``apz_ileave_xbar``, 32 lanes, 48 banks       1,633       equivalent
==========================  ============================================  ==========  ==========

The crossbar proof (``dv/formal/xbar_conflict.eqy``) compares the text
before the conflict tree with the present one at the width of the write
crossbars, and it was run once more with ``-G LANES=32 -G BANKS=48 -G
DATA_W=10`` on both sides, the lanes and banks of the build with 16 engines
at one bit more than its read crossbars' width of 9.

The partitions that read the live response pair of the DMA take in its
logic (``amend``), because the two response pairs and the error event agree
only through the relation between the pairs, which a cut at the live pair
loses.

The controller proof (``dv/formal/iterctl_layout.eqy``) compares the text
before a rewrite for readability, which defines each abort and watchdog
event once, with the present text. Both are read with the present package,
so the descriptor carries the per-aperture fields on both sides, and the
decision buffers are a black box of the same text. The four stop terms of
the present text (``stopping``, ``ded_now``, ``abort_now``, ``wdog_now``)
are amended into the partitions that read them, because the text of
``7a4f937`` sets a stop only for a live codeword not yet done and the
present one leaves that condition to these terms, which a cut at them loses.

The lane datapath built from lane groups is proved against the whole module
that it replaced
(``dv/formal/lanes_split.eqy``, 26 minutes with ``eqy -j 4`` beside other
work). The split is flattened, and each register of the whole module is
given a slice for every group under the name that the register has in the
flattened split, so that every partition holds one pipeline stage. A slice
placed on the wrong group makes its partitions fail.

Each proof was also run against a faulted copy and failed there: the
registered datapath reset of the DMA tied high, the error event taken from
the datapath pair, the controller's watchdog counter cleared by a take that
binds no slot (2 of 377 partitions fail), and the prior sums of groups 0 and
1 made to add word bit 5 and those of groups 2 and 3 not (64 of 2,689
partitions fail, the prior sums of all four groups).

The registered offer of the channel store has no eqy proof. Its record logic
is the text before it, except that the record contents are now written
through next-state values, and the assertions ``a_offer_early`` and
``a_free_early`` compare the offer registers and the free-count flags with a
decode of the present records. They are proved with the other assertions of
the channel store in the ``chbuf`` job of ``make formal``, and that job fails
with the sync-lost flag of the offer taken from the present records instead
of the next ones.
