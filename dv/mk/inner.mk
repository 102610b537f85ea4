# inner siso against the model's inner passes at every m, two slots, cancel and reset; built with
# the default parameters, the narrowest widths and the widest widths, and in the sweep at the
# NZ_MAX values between

TESTS += test-inner test-inner-cancel
LINT_TOPS += apz_inner_siso:rtl/apz_inner_siso.f

INNER_DIR := $(BUILD)/inner
INNER_VARIANTS := base narrow wide
INNER_SWEEP_VARIANTS := nz3 nz5 nz6 nz7
INNER_DEFINES_base :=
INNER_DEFINES_narrow := +define+APZ_SM_W=5 +define+APZ_LLR_W=5 +define+APZ_NZ_MAX=2
INNER_DEFINES_wide := +define+APZ_SM_W=10 +define+APZ_LLR_W=8 +define+APZ_NZ_MAX=8
INNER_DEFINES_nz3 := +define+APZ_NZ_MAX=3
INNER_DEFINES_nz5 := +define+APZ_NZ_MAX=5
INNER_DEFINES_nz6 := +define+APZ_NZ_MAX=6
INNER_DEFINES_nz7 := +define+APZ_NZ_MAX=7
INNER_RUN := +verilator+seed+3 +verilator+rand+reset+2

SWEEP_TESTS += $(addprefix test-inner-,$(INNER_SWEEP_VARIANTS))

$(INNER_DIR)/%/Vtb_inner: rtl/apz_inner_siso.f $(shell cat rtl/apz_inner_siso.f) \
		dv/tb/inner/tb_inner.sv dv/tb/inner/tb_inner_cancel.svh dv/tb/apz_model_pkg.sv $(MODEL_SRCS)
	mkdir -p $(INNER_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(INNER_DEFINES_$*) --top-module tb_inner -Mdir $(INNER_DIR)/$* \
		-Idv/tb/inner -o Vtb_inner -f rtl/apz_inner_siso.f dv/tb/apz_model_pkg.sv dv/tb/inner/tb_inner.sv \
		$(abspath $(MODEL_SRCS)) -CFLAGS "-I$(abspath $(MODEL_INC))" >$(INNER_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(INNER_DIR)/$*.build.log; false)

$(call RESULT,test-inner): $(foreach v,$(INNER_VARIANTS),$(INNER_DIR)/$(v)/Vtb_inner)
$(call RESULT,test-inner-cancel): $(INNER_DIR)/base/Vtb_inner
$(call RESULT,$(addprefix test-inner-,$(INNER_SWEEP_VARIANTS))): \
	$(BUILD)/logs/test-inner-%.result: $(INNER_DIR)/%/Vtb_inner

.PHONY: test-inner $(addprefix test-inner-,$(INNER_VARIANTS) $(INNER_SWEEP_VARIANTS))

test-inner: $(foreach v,$(INNER_VARIANTS),$(INNER_DIR)/$(v)/Vtb_inner)
	@status=0; for v in $(INNER_VARIANTS); do \
		echo "inner siso build $$v"; \
		$(INNER_DIR)/$$v/Vtb_inner $(INNER_RUN) $(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status

$(addprefix test-inner-,$(INNER_VARIANTS) $(INNER_SWEEP_VARIANTS)): test-inner-%: $(INNER_DIR)/%/Vtb_inner
	$< $(INNER_RUN) $(call COV_RUN,$@)

# a cancel while a pass initialises
test-inner-cancel: $(INNER_DIR)/base/Vtb_inner
	$< +cancel_init $(INNER_RUN) $(call COV_RUN,$@)
