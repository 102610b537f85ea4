# synthesis and layout on ASAP7 through the OpenROAD flow, for the whole subsystem, one unit or
# one sub-module: UNIT is the top module, FLIST its file list, PARAMS its top-level parameters as
# name-value pairs ("FORWARD 0"), DEFINES its build defines ("APZ_N_OUTER=4") and SDC its
# constraints; pnr runs outside CI

UNIT ?= apz_scppm
FLIST ?= rtl/$(UNIT).f
PARAMS ?=
DEFINES ?=
SDC ?= syn/constraints.sdc
SYN_CORES ?= 2

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
SYN_NAME := $(UNIT)$(if $(strip $(PARAMS)),_$(subst $(syn_space),_,$(strip $(PARAMS))))$(if \
	$(strip $(DEFINES)),_$(subst =,,$(subst $(syn_space),_,$(strip $(DEFINES)))))
SYN_DIR := $(BUILD)/syn/$(SYN_NAME)
SYN_RESULTS := $(SYN_DIR)/results/asap7/$(UNIT)/base
SYN_REPORTS := $(SYN_DIR)/reports/asap7/$(UNIT)/base
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := $(filter-out %FAKE.lib,$(wildcard $(ASAP7_LIB)/*_RVT_SS_nldm_*)) \
	$(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib)

# abc hangs with a long TMPDIR, and the flow's own makefile must run its steps one at a time
# because its floorplan targets race under -j
SYN_FLOW := TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYN_DIR) APZ_ROOT=$(CURDIR) \
	UNIT=$(UNIT) FLIST=$(FLIST) APZ_PARAMS="$(PARAMS)" \
	APZ_DEFINES="$(DEFINES)" APZ_SDC=$(SDC) NUM_CORES=$(SYN_CORES)

.PHONY: synth pnr pnr-check syn-check

syn-check:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; false)
	@test -f $(FLIST) || (echo "no file list $(FLIST) for $(UNIT)"; false)
	@test -f $(SDC) || (echo "no constraints $(SDC)"; false)
	@mkdir -p $(SYN_DIR)

# every line the summary is taken from must be present, and a missing one fails the target
synth: syn-check
	$(SYN_FLOW) synth >$(SYN_DIR)/synth.log 2>&1 || (tail -n 30 $(SYN_DIR)/synth.log; false)
	@stat=$(SYN_REPORTS)/synth_stat.txt; \
	for section in "cells$$" "Chip area"; do \
		grep -qE "$$section" $$stat 2>/dev/null \
			|| { echo "synth: $$stat has no '$$section' line"; exit 1; }; \
	done; \
	grep -E "cells$$|Chip area|fakeram|fakeregfile" $$stat
	@set -o pipefail; SYN_LIBS="$(SYN_LIBS)" SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
		SYN_SDC=$(CURDIR)/$(SDC) UNIT=$(UNIT) FLOW_HOME=$(FLOW_HOME) \
		openroad -no_init -exit syn/sta.tcl 2>&1 | grep -Ev "Warning|WARNING|INFO ODB" \
		| tee $(SYN_DIR)/sta.log
	@for section in "worst setup" "worst register to register"; do \
		slack=$$(sed -n "s/^$$section: .*, slack \(-\?[0-9.]*\) ps$$/\1/p" $(SYN_DIR)/sta.log); \
		test -n "$$slack" || { echo "synth: $(SYN_DIR)/sta.log has no '$$section' line"; exit 1; }; \
		awk -v s=$$slack 'BEGIN { exit !(s >= 0) }' \
			|| { echo "synth: $(SYN_NAME) misses 1876 ps at the slow corner ($$section $$slack ps)"; \
				exit 1; }; \
	done

pnr: syn-check
	$(SYN_FLOW) >$(SYN_DIR)/pnr.log 2>&1 || (tail -n 30 $(SYN_DIR)/pnr.log; false)
	@$(MAKE) --no-print-directory pnr-check

# the check times both corners on the routed design and fails on any missing or unparsed report
pnr-check: syn-check
	@rm -f $(SYN_REPORTS)/pnr_check.txt
	@set -o pipefail; $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
		RUN_LOG_NAME_STEM=7_pnr_check 2>&1 | sed -n 's/^pnr check: //p'
	@grep -qx "result: pass" $(SYN_REPORTS)/pnr_check.txt
