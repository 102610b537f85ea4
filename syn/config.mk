# make synth and make pnr set APZ_ROOT, UNIT (the top module), FLIST (its file list), APZ_PARAMS
# (its top-level parameters), APZ_DEFINES (its build defines) and APZ_SDC (its constraints)
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# the macro wrappers import the RAM package, which the file lists of units without RAMs leave out
APZ_FILES := $(shell cat $(APZ_ROOT)/$(FLIST))
export VERILOG_FILES = $(addprefix $(APZ_ROOT)/,$(if $(filter rtl/apz_ram_pkg.sv,$(APZ_FILES)),, \
  rtl/apz_ram_pkg.sv) $(shell cat $(APZ_ROOT)/rtl/apz_ram_macros.f) $(APZ_FILES))
export VERILOG_DEFINES = -D APZ_ASAP7_MACROS $(addprefix -D ,$(APZ_DEFINES))
export VERILOG_TOP_PARAMS = $(APZ_PARAMS)
export SDC_FILE = $(APZ_ROOT)/$(APZ_SDC)

# the slang front end reads the SystemVerilog; without abc in synth, adders keep their fast form
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# every RAM wrapper maps to these macros
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(ASAP7_DIR)/lef/fakeram7_*.lef \
  $(ASAP7_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_*.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*

# slow corner for synthesis, both corners for timing after placement
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan with room for repair buffers, and the halo the RAM tiling assumes
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# the channel store's macros in quads around shared channels, which keeps every leaf of the
# macro clock tree a few microns long, and one tile column of one buffer in a quad, which keeps
# the read selects off the single horizontal layer over the other macros
ifeq ($(UNIT),apz_chstore)
export MACRO_PLACEMENT_TCL = $(APZ_ROOT)/syn/macro_quads.tcl

# its clock pin in the middle of the lower edge, nearest the root of the tree
export IO_CONSTRAINTS = $(APZ_ROOT)/syn/clock_pin.tcl

# Its clock tree spans the die, so the clock is routed on M6 and M7 and estimated with their
# resistance, about a quarter of that of the lower layers. The buffers are placed without regard
# to the macros, because branches that bend around them reach the registers in the channels late,
# and detailed placement moves them off the macros. Every level of the tree keeps double spacing,
# because the wires over the macros share M6 with the read data of the tiles.
export MIN_CLK_ROUTING_LAYER = M6
export LAYER_PARASITICS_FILE = $(APZ_ROOT)/syn/clock_rc.tcl
export APZ_CTS_ARGS = -no_obstruction_aware -apply_ndr full
endif

# the repair times on estimated wires and detailed routing moves a slack by a few ps, so it
# aims past zero
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10

# detailed routing of the iteration controller takes more than 10 ps from a repaired hold slack
ifeq ($(UNIT),apz_iterctl)
export HOLD_SLACK_MARGIN = 20
endif

# detailed routing of the channel store takes about 35 ps from the hold slack at the write-data
# pins of its macros
ifeq ($(UNIT),apz_chstore)
export HOLD_SLACK_MARGIN = 45
endif

# the hold clock of the constraints shares the clock port, and the hold repair after the clock
# tree and after global routing needs more buffers than the flow allows
export PRE_CTS_TCL = $(APZ_ROOT)/syn/pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(APZ_ROOT)/syn/repair_limit.tcl
