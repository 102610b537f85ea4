# outer siso against the model's outer passes, built at 8, 4 and 16 engines and at the metric
# width limits

TESTS += test-outer
LINT_TOPS += apz_outer_siso:rtl/apz_outer_siso.f

OUTER_DIR := $(BUILD)/outer
OUTER_VARIANTS := n8 n4 n16 w5 w8
OUTER_DEFINES_n8 :=
OUTER_DEFINES_n4 := +define+APZ_N_OUTER=4
OUTER_DEFINES_n16 := +define+APZ_N_OUTER=16
OUTER_DEFINES_w5 := +define+APZ_SM_W=5 +define+APZ_LLR_W=5
OUTER_DEFINES_w8 := +define+APZ_LLR_W=8

$(OUTER_DIR)/%/Vtb_outer: rtl/apz_outer_siso.f $(shell cat rtl/apz_outer_siso.f) dv/tb/outer/tb_outer.sv \
		dv/tb/apz_model_pkg.sv $(MODEL_SRCS)
	mkdir -p $(OUTER_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(OUTER_DEFINES_$*) --top-module tb_outer -Mdir $(OUTER_DIR)/$* \
		-o Vtb_outer -f rtl/apz_outer_siso.f dv/tb/apz_model_pkg.sv dv/tb/outer/tb_outer.sv \
		$(abspath $(MODEL_SRCS)) -CFLAGS "-I$(abspath $(MODEL_INC))" >$(OUTER_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(OUTER_DIR)/$*.build.log; false)

$(call RESULT,test-outer): $(foreach v,$(OUTER_VARIANTS),$(OUTER_DIR)/$(v)/Vtb_outer)

test-outer: $(foreach v,$(OUTER_VARIANTS),$(OUTER_DIR)/$(v)/Vtb_outer)
	@status=0; for v in $(OUTER_VARIANTS); do \
		echo "outer siso build $$v"; \
		$(OUTER_DIR)/$$v/Vtb_outer +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status
