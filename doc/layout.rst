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
input delay               560 ps maximum, 30 ps minimum, from a
                          ``BUFx2_ASAP7_75t_R``
output delay              560 ps maximum, -10 ps minimum
core utilization          40 %, placement density 0.60
macro halo                2 um
setup corner (WC)         RVT SS libraries
hold corner (BC)          RVT FF libraries
========================  ===============================================

The maximum delays leave about 70 % of the period to the unit at each
boundary, and the minimum delays model a flop that sits right at the port of
the neighbouring unit. Both corners are timed on the routed design with the
parasitics the flow extracts, and both setup and hold are checked at both.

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
or by the sub-modules that hold its critical logic, as listed below. The
results give the parts that have been run.

================  =========  ======================================================
unit              cells      split as
================  =========  ======================================================
Outer SISO        64,302     the whole unit at four engines
                             (``DEFINES=APZ_N_OUTER=4``, inside the supported
                             range), which keeps the engine datapath and all of
                             the control, and the state-metric recursion
                             ``apz_outer_recursion`` alone
Inner SISO        239,633    the state-metric recursion ``apz_inner_rec``, which
                             is the unit's loop of one step a cycle, and the
                             super-gamma and extrinsic trees ``apz_inner_sgtree``
                             and ``apz_inner_exttree``
Extrinsic memory  93,003     one bank ``apz_ileave_wbuf`` with its two
                             register-file macros and the write buffer in front
                             of them, of which the unit has 32
================  =========  ======================================================

Every sub-module is timed with the unit constraints (``syn/constraints.sdc``),
which give its ports the same budget as a unit boundary. Inside the enclosing
unit its ports face registers or short logic, so these figures are
conservative. ``syn/internal.sdc`` holds the budget of a port that faces a
register directly and was not needed.

Results
*******

The figures are those printed by the check. The cell counts are those of
synthesis and of the routed design, which adds buffers, tap cells and the
hold repair. Slacks are in ps. Every unit listed had every net routed, no
global route overflow and no router violation, and no endpoint failed at
either corner. The run time is the wall time of the flow on the shared
8-core machine, with three threads a flow and other work running.

=======================  ===========  =============  ========  =======  =======  ===  =======
unit                     size as run  cells          setup WC  hold WC  hold BC  DRC  minutes
=======================  ===========  =============  ========  =======  =======  ===  =======
``apz_jobmgr``           whole        1,535 / 1,907  +497.0    +4.5     +11.5    0    26
``apz_pstat``            whole        5,533 / 6,136  +327.0    +11.8    +14.4    0    98
``apz_regs``             whole        5,944 / 6,714  +228.7    +20.4    +14.7    0    41
``apz_inner_rec``        sub-module   725 / 864      +119.7    +9.2     +16.6    0    13
``apz_ileave_wbuf``      sub-module   1,495 / 1,961  +366.1    +9.4     +3.5     0    32
``apz_outer_recursion``  sub-module   1,905 / 2,562  +246.5    +19.8    +20.9    0    13
=======================  ===========  =============  ========  =======  =======  ===  =======

Each row was measured by the command below, run from the top of the tree.
The compressor's flow ran before the check was added to ``make pnr``, and its
check was run on the same flow output with ``make pnr-check`` and the same
variables.

=======================  ============================================================================
unit                     command
=======================  ============================================================================
``apz_jobmgr``           ``make pnr UNIT=apz_jobmgr FLIST=rtl/apz_ctrl.f SYN_CORES=3``
``apz_pstat``            ``make pnr UNIT=apz_pstat FLIST=rtl/apz_frontend.f SYN_CORES=3``
``apz_regs``             ``make pnr UNIT=apz_regs FLIST=rtl/apz_ctrl.f SYN_CORES=3``
``apz_inner_rec``        ``make pnr UNIT=apz_inner_rec FLIST=rtl/apz_inner_siso.f SYN_CORES=3``
``apz_ileave_wbuf``      ``make pnr UNIT=apz_ileave_wbuf FLIST=rtl/apz_ileave.f SYN_CORES=3``
``apz_outer_recursion``  ``make pnr UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f SYN_CORES=3``
=======================  ============================================================================

Layouts not finished
********************

The units below have no layout figures. A flow at 6,000 cells took up to an
hour and a half on the shared machine, and these flows were stopped before
the end or not started. None of them stopped on a failure of the flow or of
the check.

- ``apz_iterctl`` (whole) was stopped in global routing after 77 minutes.
- ``apz_ingest`` (whole) was stopped in synthesis.
- ``apz_encoder`` and ``apz_dma`` (whole) were stopped in the first pass of
  detailed routing after about an hour, with 1,637 and 926 violations left to
  the router's later passes.
- ``apz_chstore`` (whole), the outer SISO at four engines,
  ``apz_inner_sgtree`` and ``apz_inner_exttree`` were not started.

The DMA was laid out whole before its latest RTL changes, with every net
routed, no router violation, +234 ps setup slack at WC and +22 ps hold slack
at BC. It has not been laid out since.
