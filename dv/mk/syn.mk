# synthesis and layout on ASAP7 through the OpenROAD flow, for one unit (UNIT, its FLIST) or the
# whole subsystem; pnr runs outside CI

UNIT ?= apz_scppm
FLIST ?= rtl/$(UNIT).f
SYN_DIR := $(BUILD)/syn/$(UNIT)
SYN_RESULTS := $(SYN_DIR)/results/asap7/$(UNIT)/base
SYN_REPORTS := $(SYN_DIR)/reports/asap7/$(UNIT)/base
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := $(filter-out %FAKE.lib,$(wildcard $(ASAP7_LIB)/*_RVT_SS_nldm_*)) \
	$(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib)

# abc hangs with a long TMPDIR
SYN_FLOW := TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYN_DIR) APZ_ROOT=$(CURDIR) \
	UNIT=$(UNIT) FLIST=$(FLIST) NUM_CORES=2

.PHONY: synth pnr syn-check

syn-check:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; false)
	@test -f $(FLIST) || (echo "no file list $(FLIST) for $(UNIT)"; false)
	@mkdir -p $(SYN_DIR)

synth: syn-check
	$(SYN_FLOW) synth >$(SYN_DIR)/synth.log 2>&1 || (tail -n 30 $(SYN_DIR)/synth.log; false)
	@grep -E "cells$$|Chip area|fakeram|fakeregfile" $(SYN_REPORTS)/synth_stat.txt
	@set -o pipefail; SYN_LIBS="$(SYN_LIBS)" \
		SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v UNIT=$(UNIT) APZ_ROOT=$(CURDIR) FLOW_HOME=$(FLOW_HOME) \
		openroad -no_init -exit syn/sta.tcl 2>&1 | grep -Ev "Warning|WARNING|INFO ODB" \
		| tee $(SYN_DIR)/sta.log
	@grep -q "slack (MET)" $(SYN_DIR)/sta.log && ! grep -q "(VIOLATED)" $(SYN_DIR)/sta.log \
		|| (echo "synth: $(UNIT) misses 1876 ps at the slow corner"; false)

pnr: syn-check
	$(SYN_FLOW) >$(SYN_DIR)/pnr.log 2>&1 || (tail -n 30 $(SYN_DIR)/pnr.log; false)
	@tail -n 40 $(SYN_REPORTS)/6_finish.rpt
