# interleaver memory against a reference memory and the model's permutation, at 8, 4 and 16 engines

TESTS += test-ileave
LINT_TOPS += apz_ileave:rtl/apz_ileave.f

MODEL_SRCS ?= $(filter-out %selftest.c,$(wildcard dv/model/*.c))
MODEL_INC ?= dv/model

ILEAVE_DIR := $(BUILD)/ileave
ILEAVE_VARIANTS := n8 n4 n16
ILEAVE_DEFINES_n8 :=
ILEAVE_DEFINES_n4 := +define+APZ_N_OUTER=4
ILEAVE_DEFINES_n16 := +define+APZ_N_OUTER=16

$(ILEAVE_DIR)/%/Vtb_ileave: rtl/apz_ileave.f $(shell cat rtl/apz_ileave.f) dv/tb/ileave/tb_ileave.sv \
		$(ILEAVE_CHECK) dv/tb/apz_model_pkg.sv $(MODEL_SRCS)
	mkdir -p $(ILEAVE_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(ILEAVE_DEFINES_$*) --top-module tb_ileave -Mdir $(ILEAVE_DIR)/$* \
		-o Vtb_ileave -f rtl/apz_ileave.f dv/tb/apz_model_pkg.sv dv/tb/ileave/tb_ileave.sv \
		$(ILEAVE_CHECK) $(abspath $(MODEL_SRCS)) -CFLAGS "-I$(abspath $(MODEL_INC))" >$(ILEAVE_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(ILEAVE_DIR)/$*.build.log; false)

$(call RESULT,test-ileave): $(foreach v,$(ILEAVE_VARIANTS),$(ILEAVE_DIR)/$(v)/Vtb_ileave)

test-ileave: $(foreach v,$(ILEAVE_VARIANTS),$(ILEAVE_DIR)/$(v)/Vtb_ileave)
	@status=0; for v in $(ILEAVE_VARIANTS); do \
		echo "interleaver build $$v"; \
		$(ILEAVE_DIR)/$$v/Vtb_ileave +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status
