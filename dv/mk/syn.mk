# synthesis and layout on ASAP7 through the OpenROAD flow, for the whole subsystem, one unit or
# one sub-module: UNIT is the top module, FLIST its file list, PARAMS its top-level parameters as
# name-value pairs ("FORWARD 0"), DEFINES its build defines ("APZ_N_OUTER=4") and SDC its
# constraints; pnr runs outside CI, and without UNIT it runs every layout of PNR_LAYOUTS

# a plain make pnr, with no UNIT given, lays out the block unit by unit
PNR_ALL := $(if $(filter undefined,$(origin UNIT)),1)

UNIT ?= apz_scppm
FLIST ?= rtl/$(UNIT).f
PARAMS ?=
DEFINES ?=
SDC ?= syn/constraints.sdc
SYN_CORES ?= 2

# The layouts of a plain make pnr, each as the variables of one make pnr call. Units up to 40,000
# cells go through whole, the outer SISO at four engines, and the inner SISO and the extrinsic
# memory, which are larger, by their sub-modules at the parameters of their instances.
PNR_LAYOUTS := jobmgr regs combine encoder iterctl dma pstat ingest chstore \
	inner_rec inner_prep inner_fetch inner_ctrl inner_lanegroup0 inner_lanegroup1 \
	inner_lanegroup2 inner_lanegroup3 inner_sggroup inner_sgjoin inner_extgroup0 \
	inner_extgroup1 inner_extgroup2 inner_extgroup3 inner_extjoin inner_wstore inner_bstore \
	outer_siso outer_recursion ileave_wbuf ileave_xbar_addr ileave_xbar_data ileave_qpp
PNR_RESULTS = $(BUILD)/syn/layouts

pnr_jobmgr := UNIT=apz_jobmgr FLIST=rtl/apz_ctrl.f
pnr_regs := UNIT=apz_regs FLIST=rtl/apz_ctrl.f
pnr_combine := UNIT=apz_combine FLIST=rtl/apz_combine.f SYN_CORES=4
pnr_encoder := UNIT=apz_encoder FLIST=rtl/apz_encoder.f
pnr_iterctl := UNIT=apz_iterctl FLIST=rtl/apz_iterctl.f SYN_CORES=6
pnr_dma := UNIT=apz_dma FLIST=rtl/apz_dma.f
pnr_pstat := UNIT=apz_pstat FLIST=rtl/apz_frontend.f SYN_CORES=4
pnr_ingest := UNIT=apz_ingest FLIST=rtl/apz_frontend.f SYN_CORES=4
pnr_chstore := UNIT=apz_chstore FLIST=rtl/apz_frontend.f SYN_CORES=6
pnr_inner_rec := UNIT=apz_inner_rec FLIST=rtl/apz_inner_siso.f
pnr_inner_prep := UNIT=apz_inner_prep FLIST=rtl/apz_inner_siso.f
pnr_inner_fetch := UNIT=apz_inner_fetch FLIST=rtl/apz_inner_siso.f SYN_CORES=8
pnr_inner_ctrl := UNIT=apz_inner_ctrl FLIST=rtl/apz_inner_siso.f
pnr_inner_lanegroup0 := UNIT=apz_inner_lanegroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 0" \
	SYN_CORES=4
pnr_inner_lanegroup1 := UNIT=apz_inner_lanegroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 1" \
	SYN_CORES=4
pnr_inner_lanegroup2 := UNIT=apz_inner_lanegroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 2" \
	SYN_CORES=4
pnr_inner_lanegroup3 := UNIT=apz_inner_lanegroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 3" \
	SYN_CORES=4
pnr_inner_sggroup := UNIT=apz_inner_sggroup FLIST=rtl/apz_inner_siso.f
pnr_inner_sgjoin := UNIT=apz_inner_sgjoin FLIST=rtl/apz_inner_siso.f
pnr_inner_extgroup0 := UNIT=apz_inner_extgroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 0" \
	SYN_CORES=4
pnr_inner_extgroup1 := UNIT=apz_inner_extgroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 1" \
	SYN_CORES=4
pnr_inner_extgroup2 := UNIT=apz_inner_extgroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 2" \
	SYN_CORES=4
pnr_inner_extgroup3 := UNIT=apz_inner_extgroup FLIST=rtl/apz_inner_siso.f PARAMS="GROUP 3" \
	SYN_CORES=4
pnr_inner_extjoin := UNIT=apz_inner_extjoin FLIST=rtl/apz_inner_siso.f SDC=syn/internal.sdc \
	SYN_CORES=4
pnr_inner_wstore := UNIT=apz_inner_wstore FLIST=rtl/apz_inner_siso.f PARAMS="DELAY 13" \
	SYN_CORES=4
pnr_inner_bstore := UNIT=apz_inner_bstore FLIST=rtl/apz_inner_siso.f SYN_CORES=4
pnr_outer_siso := UNIT=apz_outer_siso FLIST=rtl/apz_outer_siso.f DEFINES=APZ_N_OUTER=4 SYN_CORES=6
pnr_outer_recursion := UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f
pnr_ileave_wbuf := UNIT=apz_ileave_wbuf FLIST=rtl/apz_ileave.f
pnr_ileave_xbar_addr := UNIT=apz_ileave_xbar FLIST=rtl/apz_ileave.f PARAMS="DATA_W 10"
pnr_ileave_xbar_data := UNIT=apz_ileave_xbar FLIST=rtl/apz_ileave.f PARAMS="DATA_W 22"
pnr_ileave_qpp := UNIT=apz_ileave_qpp FLIST=rtl/apz_ileave.f SYN_CORES=4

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

.PHONY: synth pnr pnr-check syn-check $(addprefix pnr-layout-,$(PNR_LAYOUTS))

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

ifeq ($(PNR_ALL),1)
# The layouts run one after another, whatever the job count, because the largest takes most of the
# machine's memory. Every layout runs, and the target fails at the end when any of them failed or
# left no result.
pnr:
	@for layout in $(PNR_LAYOUTS); do \
		$(MAKE) --no-print-directory pnr-layout-$$layout || exit 1; \
	done
	@failed=0; for layout in $(PNR_LAYOUTS); do \
		result=$$(cat $(PNR_RESULTS)/$$layout 2>/dev/null || echo "no result"); \
		printf "pnr: %-18s %s\n" $$layout "$$result"; \
		test "$$result" = pass || failed=1; \
	done; \
	test $$failed = 0 || { echo "pnr: a layout missed"; exit 1; }
else
pnr: syn-check
	$(SYN_FLOW) >$(SYN_DIR)/pnr.log 2>&1 || (tail -n 30 $(SYN_DIR)/pnr.log; false)
	@$(MAKE) --no-print-directory pnr-check
endif

# one layout of the list by its name, which records its result and leaves the verdict to pnr
$(addprefix pnr-layout-,$(PNR_LAYOUTS)): pnr-layout-%:
	$(if $(pnr_$*),,$(error no layout named $*))
	@mkdir -p $(PNR_RESULTS); rm -f $(PNR_RESULTS)/$*
	@echo 'pnr: $* ($(pnr_$*))'
	@if $(MAKE) --no-print-directory pnr $(pnr_$*); then result=pass; else result=fail; fi; \
		echo $$result >$(PNR_RESULTS)/$*

# the check times both corners on the routed design and fails on any missing or unparsed report
pnr-check: syn-check
	@rm -f $(SYN_REPORTS)/pnr_check.txt
	@set -o pipefail; $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
		RUN_LOG_NAME_STEM=7_pnr_check 2>&1 | sed -n 's/^pnr check: //p'
	@grep -qx "result: pass" $(SYN_REPORTS)/pnr_check.txt
