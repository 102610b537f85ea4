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

``make pnr UNIT=<module> FLIST=<file list>`` runs the flow to the end in
``build/syn/<module>``. ``PARAMS`` sets top-level parameters of the module,
``DEFINES`` sets build defines (``APZ_N_OUTER=4``) and ``SDC`` selects other
constraints. The flow reads the RAM macros of the platform, so every RAM
wrapper is laid out as it is built.

========================  ===============================================
setting                   value
========================  ===============================================
clock ``i_clk``           1,876 ps (533 MHz)
input delay               560 ps maximum, 90 ps minimum, from a
                          ``BUFx2_ASAP7_75t_R``
output delay              560 ps maximum, -70 ps minimum
core utilization          40 %, placement density 0.60
macro halo                2 um
setup corner (WC)         RVT SS libraries
hold corner (BC)          RVT FF libraries
========================  ===============================================

The maximum delays leave about 70 % of the period to the unit at each
boundary, and the minimum delays model a flop that sits right at the port of
the neighbouring unit (30 ps of clock-to-q at an input, 10 ps of hold time at
an output). The neighbouring unit is clocked from the same tree, so its flop
launches and captures an insertion delay after the ideal clock edge, as the
unit's own flops do once the clock is propagated. Both minimum delays are
therefore moved by 60 ps, the smallest insertion delay of a unit laid out
alone (``apz_jobmgr``, 63 ps at BC). Without it, the hold repair after
clock-tree synthesis must delay every input path by about the unit's own
insertion delay. A clock latency on a virtual clock would be the usual way
to say this, but the flow drops a virtual clock's latency without
``-source`` once the clock is propagated. The maximum delays still refer to
the ideal edge.

Both corners are timed on the routed design with the parasitics the flow
extracts, and both setup and hold are checked at both.

After the flow, ``syn/pnr_check.tcl`` reads its reports and times the routed
design once more at each corner, because the finish report gives only the
worst slack over both corners. It prints one line a figure and writes them
to ``pnr_check.txt`` in the flow's reports. ``make pnr-check`` with the same
variables runs the check alone on an existing flow output. ``make pnr`` fails
when any of these holds:

- a signal net with two or more pins has no wires, or the last global route
  has overflow,
- the detailed router ends with a violation, or its DRC report lists one,
- the worst setup or hold slack at WC or at BC is negative,
- the worst slacks of the finish report differ by more than 1 ps from the
  worst of the two corners timed by the check,
- a report, a section of the finish report or a figure is missing, or a line
  of a section read by the check does not parse.

Units past 40,000 cells
***********************

Three units are too large to lay out whole in the time and memory the flow
needs (about 18 GB at 60,000 cells). Each is taken through at a smaller size
or by its sub-modules, as listed below. The super-gamma and extrinsic trees
of the inner SISO are each split into a lane group and a join that are laid
out alone. All four have been laid out.

================  =========  ======================================================
unit              cells      split as
================  =========  ======================================================
Outer SISO        64,389     the whole unit at four engines
                             (``DEFINES=APZ_N_OUTER=4``, 32,696 cells, inside the
                             supported range), which keeps the engine datapath
                             and all of the control, and the state-metric
                             recursion ``apz_outer_recursion`` alone
Inner SISO        237,628    every distinct sub-module alone: the recursion
                             ``apz_inner_rec``, the LLR front ``apz_inner_prep``,
                             the control ``apz_inner_ctrl``, the channel fetch
                             ``apz_inner_fetch`` and the lane datapath
                             ``apz_inner_lanes``, and the lane groups and joins
                             of the super-gamma tree (``apz_inner_sggroup``,
                             ``apz_inner_sgjoin`` of 7,268 cells) and of the
                             extrinsic tree (``apz_inner_extgroup``,
                             ``apz_inner_extjoin`` of 25,694 cells)
Extrinsic memory  93,032     one bank ``apz_ileave_wbuf`` with its two
                             register-file macros and the write buffer in front
                             of them, of which the unit has 32, the address
                             generator ``apz_ileave_qpp`` and the crossbar
                             ``apz_ileave_xbar``
================  =========  ======================================================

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

Synthesis of the units
**********************

Each unit is also synthesized alone with ``make synth UNIT=<module>
FLIST=<file list> SYN_CORES=1`` and timed at the slow corner at 1,876 ps
with the unit constraints, before placement. The file lists are those of the
layout runs (Results). The cells are the total of the synthesis report,
macros included, and the slack is the worst setup slack after the design
repair that ``syn/sta.tcl`` runs ahead of timing. The run time is the wall
time of ``make synth`` and the peak memory the largest resident size of any
of its steps, both from ``/usr/bin/time -v``. The units ran one at a time
with one thread under ``nice -n 19``, beside layout flows on the shared
8-core machine.

The channel store, the iteration controller, the register block and the DMA
were synthesized on the present RTL. The other rows were measured on an
earlier tree, and the layout runs of the partial statistics, the ingest and
the encoder synthesized the same cell counts from the present RTL.

==================  =======  ======  =================  =======  =======
unit                cells    macros  worst slack (ps)   minutes  peak GB
==================  =======  ======  =================  =======  =======
``apz_jobmgr``      1,535    0       +645.8             0.6      0.3
``apz_regs``        6,014    0       +390.3             0.6      0.3
``apz_pstat``       5,533    0       +458.9             1.2      0.3
``apz_ingest``      8,182    0       +421.3             0.8      0.3
``apz_dma``         9,336    0       +478.1             0.6      0.3
``apz_encoder``     8,859    8       +387.9             0.9      0.3
``apz_iterctl``     17,723   12      +202.7             1.0      0.3
``apz_outer_siso``  64,389   19      +472.1             7.1      0.6
``apz_ileave``      93,032   64      +282.3             8.6      0.6
``apz_inner_siso``  237,628  8       +227.8             29.2     2.0
``apz_chstore``     14,965   96      +46.7              0.8      0.3
==================  =======  ======  =================  =======  =======

No unit misses timing. The tightest unit is the channel store, whose worst
path runs from the input ``i_sym[25]`` through the check-bit encoder, a chain
of ten cells, to the gathered code word ``code_r[0][0]``, and its worst path
from a macro output to a register has +641.5 ps. Before the design repair
the worst path is -689.0 ps, from ``i_sym_valid`` to the macro address pins.
The next two are the inner SISO, whose worst path runs from the register
``fwd_j[2]`` into the forward recursion (``g_alpha[3].u_rec.o_metric``), and
the iteration controller, whose worst path runs from the input
``i_wdog_cycles[7]`` to the register ``o_out_desc[46]``. The worst path of the encoder starts and ends at one
write-data register (``u_coder.o_wr_data[3]``). Its output reaches 128
write-data pins of the register-file macros, because the RAM wrapper repeats
the write data in every lane of a packed macro word, and it takes 1,131 ps
from the clock before placement.

The recursions were timed alone on the same RTL, ``apz_inner_rec`` with the
constraints of an internal block (``make synth UNIT=apz_inner_rec
FLIST=rtl/apz_inner_siso.f SDC=syn/internal.sdc``) and
``apz_outer_recursion`` with the unit constraints (``make synth
UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f``). Their worst slacks
are +638.2 ps (725 cells) and +595.6 ps (1,905 cells).

Results
*******

The figures are those printed by the check. The cell counts are those of
synthesis and of the routed design, which adds buffers, tap cells and the
hold repair. Slacks are in ps. Every unit listed had every net routed, no
global route overflow and no router violation, and no endpoint failed at
either corner. The run time is the wall time of the flow on the shared
8-core machine, with two to six threads a flow and other work running, and
the peak memory is the largest resident size of any step, both as measured
by ``/usr/bin/time -v`` around ``make pnr``. The flows of the encoder and
the extrinsic join were held for 45 minutes while the whole block was
synthesized, and their minutes leave out that pause (76 and 92 minutes by
``/usr/bin/time``).

These units were laid out with the present constraints:

=======================  ===========  ===============  ========  =======  =======  ===  =======  =======
unit                     size as run  cells            setup WC  hold WC  hold BC  DRC  minutes  peak GB
=======================  ===========  ===============  ========  =======  =======  ===  =======  =======
``apz_jobmgr``           whole        1,535 / 1,773    +533.5    +19.8    +46.5    0    12       1.5
``apz_inner_rec``        sub-module   725 / 864        +119.7    +69.2    +21.8    0    8        1.2
``apz_inner_ctrl``       sub-module   795 / 1,068      +521.6    +20.7    +29.9    0    7        1.3
``apz_ileave_xbar``      sub-module   2,389 / 2,864    +13.0     +165.5   +85.3    0    29       2.9
``apz_ileave_wbuf``      sub-module   1,542 / 1,898    +451.8    +25.7    +34.4    0    22       2.8
``apz_outer_recursion``  sub-module   1,905 / 2,356    +251.4    +5.7     +42.7    0    15       1.7
``apz_inner_sgjoin``     sub-module   7,268 / 8,158    +392.1    +19.9    +30.4    0    52       3.5
``apz_inner_sggroup``    sub-module   9,571 / 10,415   +376.1    +16.7    +38.4    0    56       3.0
``apz_iterctl``          whole        17,124 / 20,148  +177.2    +76.2    +20.1    0    97       9.4
``apz_inner_prep``       sub-module   5,419 / 6,410    +619.1    +18.9    +28.5    0    34       2.5
``apz_inner_fetch``      sub-module   14,716 / 15,407  +274.2    +15.6    +33.5    0    42       6.6
``apz_regs``             whole        6,014 / 6,651    +238.4    +27.3    +50.1    0    26       2.7
``apz_pstat``            whole        5,533 / 5,963    +317.3    +10.7    +31.4    0    25       2.5
``apz_inner_extgroup``   sub-module   22,277 / 23,997  +299.1    +37.9    +45.4    0    54       7.9
``apz_ingest``           whole        8,182 / 9,028    +360.1    +26.6    +44.5    0    21       3.3
``apz_encoder``          whole        8,859 / 9,572    +116.9    +39.1    +5.5     0    31       4.3
``apz_inner_extjoin``    sub-module   25,694 / 30,459  +371.8    +46.6    +23.2    0    47       10.1
``apz_dma``              whole        9,336 / 10,469   +316.1    +25.7    +42.9    0    27       6.2
``apz_inner_lanes``      sub-module   25,246 / 27,295  +272.4    +42.0    +39.2    0    43       10.1
``apz_outer_siso``       4 engines    32,696 / 37,209  +87.7     +29.7    +0.9     0    84       12.6
=======================  ===========  ===============  ========  =======  =======  ===  =======  =======

The outer SISO at four engines also has 12 register-file macros, and its
worst hold at BC (+0.9 ps) is at a data pin of a window-store macro. Its
hold repair after clock-tree synthesis buffered 484 endpoints with 2,348
buffers, and the detailed router counted 7,607, 693, 354, 5, 1, 1 and 0
violations in seven passes (50 of its 84 minutes). It ran with the flow's
own macro placement, so the boundary weight of the earlier run is not
needed. The lane datapath ran in two parts. A first run took it through
global routing and was stopped in detailed routing for time, and a second
run of the same RTL, which the flow resumed from that global route, did the
detailed routing and the rest in 33 minutes at 10.1 GB. The steps up to
global routing had taken 10 minutes of the first run, so the row gives 43.
Its hold repair buffered 191 endpoints with 107 buffers, and the router
counted 6,261, 756, 467, 10 and 0 violations in five passes (29 minutes).

With the present constraints the hold repair after clock-tree synthesis
found no violation in the job manager, where with the earlier minimum delays
of 30 ps and -10 ps it had buffered 119 endpoints with 134 buffers. In the
LLR front it buffered 26 endpoints with 33 buffers, and the routed front has
6,410 cells against 7,191 under the earlier delays. In the register block it
buffered 4 endpoints with 4 buffers, in the partial statistics 63 endpoints
with 172 buffers, in the ingest 74 endpoints with 74 buffers, in the DMA 234
endpoints with 333 buffers and in the encoder 117 endpoints with 318
buffers. The encoder's worst hold at BC (+5.5 ps) and its worst setup at WC
(+116.9 ps) are both at pins of its register-file macros.

In the iteration controller, the channel fetch and the lane group and join
of the extrinsic tree the hold repair buffered many endpoints (1,381 with
1,297 buffers in the controller, 667 with 270 in the fetch, 410 with 1,028
in the lane group, 787 with 3,718 in the join), and detailed routing took
most of the run and set the peak memory. The router counted 5,138, 637, 494,
7 and 0 violations in five passes of the controller (68 of its 97 minutes),
3,830, 487, 233, 7 and 0 in five passes of the fetch (25 of its 42
minutes), 5,504, 554, 334, 20, 2, 2 and 0 in seven passes of the lane group
(40 of its 54 minutes) and 7,500, 855, 533, 7, 1, 1 and 0 in seven passes of
the join (30 of its 47 minutes).

The address generator of the extrinsic memory was laid out with the earlier
minimum port delays (30 ps at the inputs and -10 ps at the outputs) and the
same maximum delays, and has not been laid out again, for time:

=======================  ===========  ===============  ========  =======  =======  ===  =======
unit                     size as run  cells            setup WC  hold WC  hold BC  DRC  minutes
=======================  ===========  ===============  ========  =======  =======  ===  =======
``apz_ileave_qpp``       sub-module   10,380 / 10,216  +151.8    +36.6    +31.6    0    79
=======================  ===========  ===============  ========  =======  =======  ===  =======

The iteration controller was laid out before three changes of its stop
logic: it keeps the job and abort flag of every codeword waiting in the
channel store, and it holds an abort or a watchdog expiry that arrives
after an outer pass has completed for the check of that pass. The first
took it from 17,124 to 17,723 cells in synthesis. It has not been laid out
since. Every other row was laid out on the present logic. The register,
state and checker renames of the house style came later and change no
logic (equal Yosys cell counts before and after, unit by unit).

Each row was measured by ``make pnr UNIT=<unit> FLIST=<list>`` from the top
of the tree, with ``SYN_CORES=6`` for the iteration controller, the channel
fetch, the lane datapath, the outer SISO and the lane group and join of the
extrinsic tree and ``SYN_CORES=2`` for the rest. The outer SISO ran with
``DEFINES=APZ_N_OUTER=4``. The extrinsic join ran with ``SDC=syn/internal.sdc``, as
explained above. The file list is ``rtl/apz_ctrl.f`` for the job manager and
the register block, ``rtl/apz_frontend.f`` for the partial statistics, the
ingest and the channel store, and the unit's own list (``rtl/apz_dma.f``,
``rtl/apz_encoder.f``, ``rtl/apz_iterctl.f``, ``rtl/apz_inner_siso.f``,
``rtl/apz_ileave.f``, ``rtl/apz_outer_siso.f``) for the others.

The two trees of the inner SISO were synthesized alone with ``make synth
UNIT=<tree> FLIST=rtl/apz_inner_siso.f``. The super-gamma tree has +314.9 ps
at WC with the unit constraints (an input to its first register stage) and
+790.4 ps between registers. The extrinsic tree has +571.9 ps between
registers, but with the unit constraints its path from ``i_mode`` to
``o_valid`` through the whole module misses by 385.6 ps. With
``SDC=syn/internal.sdc``, which gives its ports the budget they have inside
the SISO, that path has +34.4 ps. In the whole-block synthesis every path of
both trees has positive slack. These figures predate the split of both trees
into lane groups and joins.

Detailed routing of a dense block
*********************************

The crossbar ``apz_ileave_xbar`` has no register and is built almost
entirely from wide and-or cells (``AO22x1``, ``AO221x1``, ``AO32x1``), 2,389
of them on a core 25 um on a side. The first pass of the detailed router
leaves about 3,000 violations, nearly all of them end-of-line keep-out,
shorts and spacing on M2 between the pins of neighbouring cells. The later
passes clear them: the router counted 2,997, 1,128, 1,165, 115, 13, 1, 1 and
0 violations in eight passes, which took 23 of the flow's 29 minutes (41 of
49 in a run beside more work). The earlier run of the crossbar had been
stopped after its first pass, so it had not failed. The crossbar has no
register, so both sets of minimum port delays give it the same slacks.

Neither the floorplan nor the pin placement is the cause. At 20 % core
utilization the first pass still left 2,787 violations, because the
placement density of 0.60, not the core size, sets how closely the cells
sit, and the global route of the crossbar has no overflow at either size. A
padding of one site on each side of every cell in global and detailed
placement (``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` and
``CELL_PAD_IN_SITES_DETAIL_PLACEMENT`` at 1) cut the first pass to 2,086
violations and the routing to seven passes in 29 minutes. The padding is not
in ``syn/config.mk``: every unit routes without it, and it would change the
placement of every unit laid out so far.

Clock of the channel store
**************************

The channel store keeps its three buffers in 96 ``fakeram7_256x34`` macros:
36,006 um\ :sup:`2` of macros (57,099 um\ :sup:`2` with their halos) beside
1,859 um\ :sup:`2` of standard cells. At 40 % utilization the core is 308 um
on a side, and the macro placer spreads the macros in rows over all of it.
Clock-tree synthesis builds one tree for the 96 macro clock pins and another
for the 1,515 registers, joins them at the root and adds two delay buffers
to balance their average latencies. The macro tree groups up to four macros
within 84 um under one leaf buffer, and the long leaf wires and the buffers
that the clock-net repair adds on some branches but not others leave the
macros 348 to 678 ps after the clock edge at BC, a spread of 330 ps, with
the registers near 470 ps.

Two kinds of path then miss hold at the macro pins. A register feeding a
macro misses by up to 174 ps at BC (742 endpoints) where its macro sits on
a late branch. A path from an input port misses by up to 523 ps, because the
read row and buffer (``i_rd_row``, ``i_rd_buf``, ``i_rd_valid``) and the
symbol of a row's last write (``i_sym``) reach the macro address and data
pins through multiplexers alone, while the minimum input delay assumes the
60 ps tree of a small unit. The same late tree costs setup on the outputs,
whose maximum delay keeps the ideal edge (-110 ps at WC on ``o_rdy_valid``
after the setup repair of the first run). The hold repair then stops with
about 500 ps left (RSZ-0066), and detailed placement fails on the hold
buffers it did insert, which crowd the macro pins.

The settings below were tried on the placed design of a later run with the
present constraints, timed after clock-tree synthesis and before any repair.
The compact floorplan used 55 % utilization (a core of 262 um), a
macro-placer boundary weight of 0 and a placement that was neither timing-
nor routability-driven.

================================  ===========  =============  ============  ============
clock-tree setting                floorplan    macro clock    register to   any path to
                                               at BC (ps)     macro hold    macro hold
                                                              at BC (ps)    at BC (ps)
================================  ===========  =============  ============  ============
flow default                      40 %         348 to 678     -173.5        -522.7
buffers every 20 um               40 %         481 to 678     -135.3        -566.3
flow default                      compact      285 to 602     -148.5        -522.5
buffers every 20 um               compact      376 to 638     -92.4         -568.4
================================  ===========  =============  ============  ============

The worst path to the macro pins starts at an input port in every case.
Buffers every 50 um, a macro cluster diameter of 30 um, ``-balance_levels``
and ``-no_insertion_delay`` left the worst hold at the macro pins within
70 ps of the default at WC. Two macros a cluster within 20 um was 300 ps
worse, the tree without the clock-net repair reached 1,290 ps at WC, and one
macro a cluster made the tool crash. The full clock-tree step with buffers
every 20 um on the 40 % floorplan ended as the first run did, after 14
minutes: the setup repair left -217 ps at WC on ``o_rdy_desc`` (121
endpoints), the hold repair left -481 ps, and detailed placement failed on
171 hold buffers. Timed on that unfinished placement, 265 endpoints fed
from the inputs and 35 fed from registers miss hold at BC. None of these
settings is in ``syn/config.mk``, because none closed the unit.

The tiling is not the cause. Fewer, larger macros would spread the clock
pins further, because ``fakeram7_2048x39`` needs seven macros a buffer, 21
in all, of 71,127 um\ :sup:`2` (87,165 um\ :sup:`2` with halos), twice the
area of the present tiling, so the tiling is left as it is. What remains is
to give the macros a clock close to that of the logic that drives them: a
register between the input ports and the macro pins (a change of the RTL
and of the channel store's read latency), or a floorplan that places the
macros in a compact array around the clock entry with the registers beside
their pins. The floorplan was not tried.

The register was tried on a copy of the design that is not in the
repository. Every macro address, write-enable and write-data pin was driven
from a flop of the channel store (the chip enable through one AND3 of the
wrapper's tile decode), which made the read latency 3 cycles. Synthesized
alone the unit grew from 14,965 to 18,290 cells at +666.6 ps, and the 105
top-level tests run on it passed, with the same 8,833 cycles a codeword. Its ``make
pnr`` failed in clock-tree synthesis after 19 minutes (1.1 GB at the peak),
where detailed placement could not place one leaf buffer of the register
tree (DPL-0036), which clock-tree synthesis had put in a gap of 5.7 um
between two macros, about 1.7 um once their halos are taken off. Timed on that placement with the propagated clock, the
macro clock pins came 1,217 ps after the edge at BC, behind a leaf buffer of
350 ps and 378 ps of wire, while the registers saw about 465 ps. Hold
missed by up to 650 ps at BC and 620 ps at WC on at least 2,000 endpoints
(the count stopped there), of which 847 were macro pins and the others
were fed from input ports, which now reach the new registers. Setup missed
by 525 ps at WC on 247 endpoints. The register removes the port paths to the
macros, but the unit's own clock insertion of about 465 ps still exceeds the
60 ps that the minimum port delays assume, and the macro tree stays the
later one. The change was not kept, because it did not close the unit, and
the whole-block netlist is of the design without it.

Macro quads and the unit's own clock
====================================

A fourth attempt changed two things at once, in flow files that are not in
the repository. The macros were placed by a script instead of the macro
placer, in quads of two columns that face a shared channel of 12 um, with
the upper macro of each column flipped, so that the four clock pins of a
quad lie within a few microns of one another. The quads form an array of 8
by 3 in the middle of the core. The minimum port delays (30 ps at the
inputs and -10 ps at the outputs) were given on a second clock of the
``i_clk`` port, with the clock pin of one of the unit's own registers as
their reference pin, so that they start from the unit's propagated clock at
each corner. A chip clock tree would balance the neighbouring flops with the
unit's own registers, and the fixed 60 ps of the present constraints models
a small unit only. The maximum delays kept the ideal edge of ``i_clk``.
Clock-tree synthesis was given the ``i_clk`` net by name, because it stops
on two clocks that share a net (CTS-0114).

A copy of the unit with two symbols a row (48 macros, 8,006 cells, a core of
219 um) was taken through the clock-tree step in a script, timed after
clock-tree synthesis and again after its hold repair and detailed placement:

============  ==============  ===========  ===========  ==========  =======  ==========
floorplan     minimum delays  macro clock  register to  port to     hold     worst hold
                              at BC (ps)   macro hold   macro hold  buffers  after repair
                                           at BC (ps)   at BC (ps)  added    at BC (ps)
============  ==============  ===========  ===========  ==========  =======  ==========
macro placer  60 ps           264 to 391   -68.7        -231.8      not run  not run
macro placer  unit's tree     264 to 391   -68.7        +12.6       851      -12.5
quads         60 ps           282 to 300   -29.1        -229.2      2,754    -3.6
quads         unit's tree     282 to 300   -29.1        +11.5       51       -1.1
============  ==============  ===========  ===========  ==========  =======  ==========

The minimum delays remove the port paths from the hold repair, and the
quads cut the spread of the macro clock and the register-to-macro hold, so
only a few buffers are left to crowd the macro pins, where detailed
placement had failed at full size. Both copies and their runs used no more
than 0.9 GB.

The full unit was then taken through ``make pnr UNIT=apz_chstore
FLIST=rtl/apz_frontend.f SYN_CORES=6`` with both changes. It passed
clock-tree synthesis for the first time. The hold repair buffered 1,434
endpoints with 2,038 buffers, detailed placement passed, and after the step
no hold violation was left and the worst setup slack at WC was +2.4 ps.
Global routing removed its overflow in extra iterations, its repair fixed
43 setup endpoints, and timed on the global route the worst setup slack was
+1.5 ps at WC with no hold violation. Detailed routing was killed by the
out-of-memory killer after 14 minutes, at 14.0 GB and half-way through its
first pass (2,164 violations), while a testbench build, the whole-block
synthesis and a proof ran beside it. That is the best the unit has reached,
and it has no routed figure. Neither change is in ``syn/``, because the
minimum-delay rule changes the constraints of every unit, which were laid
out under the present ones, and because the unit has not closed with them.
The job manager and the register block closed under that rule as well
(hold +71.5 ps and +66.5 ps at WC, +49.5 ps and +45.9 ps at BC), and one
extrinsic-memory bank with only +1.0 ps of hold at BC.

Layouts that did not close
**************************

The flow below has not closed. A flow stopped for time or for memory is not
finished, which says nothing about the design. The figures are the best of every run so far.

- The channel store (``make pnr UNIT=apz_chstore FLIST=rtl/apz_frontend.f``,
  14,965 cells and 96 macros) has not closed in four attempts. The first,
  with the earlier minimum port delays, left -110 ps of setup at WC and
  -537 ps of hold at BC after the repairs, with detailed placement failing
  on 21 hold buffers. The second, with the present constraints, was stopped
  at clock-tree synthesis to try the clock settings on its placement. The
  third, of a copy with a register in front of every macro pin, failed in
  clock-tree synthesis with -650 ps of hold at BC. The fourth, with the
  macro quads and the minimum delays on the unit's own clock, passed
  clock-tree synthesis and global routing with +1.5 ps of setup at WC and no
  hold violation, and was killed by the out-of-memory killer in detailed
  routing at 14.0 GB (Macro quads and the unit's own clock).
