# decoder core: both sisos, the extrinsic memory and the iteration controller wired together with
# a behavioral channel store and dma, checked against the model's passes, records and decisions;
# measure-core-throughput runs outside ci

CORE_DIR := $(BUILD)/core
CORE_LIST := dv/tb/core/core.f
CORE_UNIT_LISTS := rtl/apz_prim.f rtl/apz_inner_siso.f rtl/apz_outer_siso.f rtl/apz_ileave.f \
	rtl/apz_iterctl.f
CORE_TB := dv/tb/apz_model_pkg.sv dv/tb/core/tb_core.sv $(ILEAVE_CHECK)
CORE_RUN := +verilator+seed+7 +verilator+rand+reset+2

# parameter builds, the range ends in the suite and the values between them in the sweep
CORE_DEFINES_base :=
CORE_DEFINES_l5 := +define+APZ_LLR_W=5
CORE_DEFINES_l6 := +define+APZ_LLR_W=6
CORE_DEFINES_l8 := +define+APZ_LLR_W=8
CORE_DEFINES_n4 := +define+APZ_N_OUTER=4
CORE_DEFINES_n16 := +define+APZ_N_OUTER=16
CORE_VARIANTS := l5 l8 n4 n16
CORE_SWEEP_VARIANTS := l6

TESTS += test-core test-core-init $(addprefix test-core-,$(CORE_VARIANTS))
SWEEP_TESTS += $(addprefix test-core-,$(CORE_SWEEP_VARIANTS))

# the core list must name every file of the unit lists
$(CORE_DIR)/%/Vtb_core: $(CORE_LIST) $(CORE_UNIT_LISTS) $(shell cat $(CORE_LIST) $(CORE_UNIT_LISTS)) \
		$(CORE_TB) $(MODEL_SRCS) $(MODEL_HDRS)
	@missing=$$(cat $(CORE_UNIT_LISTS) | sort -u | grep -vxF -f $(CORE_LIST)); \
		test -z "$$missing" || (echo "$(CORE_LIST) lacks $$missing"; false)
	rm -rf $(CORE_DIR)/$* && mkdir -p $(CORE_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(CORE_DEFINES_$*) --top-module tb_core -Mdir $(CORE_DIR)/$* \
		-o Vtb_core -f $(CORE_LIST) $(CORE_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(CORE_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(CORE_DIR)/$*.build.log; false)

$(call RESULT,test-core test-core-init): $(CORE_DIR)/base/Vtb_core
$(call RESULT,$(addprefix test-core-,$(CORE_VARIANTS) $(CORE_SWEEP_VARIANTS))): \
	$(BUILD)/logs/test-core-%.result: $(CORE_DIR)/%/Vtb_core

.PHONY: test-core test-core-init measure-core-throughput \
	$(addprefix test-core-,$(CORE_VARIANTS) $(CORE_SWEEP_VARIANTS))

# the tests share their builds, made under a lock because the test runner starts them in parallel
CORE_BUILD = mkdir -p $(CORE_DIR) && flock $(CORE_DIR)/.lock $(MAKE) --no-print-directory

test-core:
	@$(CORE_BUILD) $(CORE_DIR)/base/Vtb_core
	$(CORE_DIR)/base/Vtb_core +test=core +seed=11 $(CORE_RUN) $(call COV_RUN,$@)

measure-core-throughput:
	@$(CORE_BUILD) $(CORE_DIR)/base/Vtb_core
	$(CORE_DIR)/base/Vtb_core +test=throughput +seed=23 $(CORE_RUN) $(call COV_RUN,$@)

# the same plan from other random initial states of the design
CORE_INIT_SEEDS := 3 12
test-core-init:
	@$(CORE_BUILD) $(CORE_DIR)/base/Vtb_core
	@status=0; for s in $(CORE_INIT_SEEDS); do \
		echo "initial state seed $$s"; \
		$(CORE_DIR)/base/Vtb_core +test=core +seed=11 +verilator+seed+$$s +verilator+rand+reset+2 \
			$(call COV_RUN,$@.$$s) \
			|| status=1; \
	done; exit $$status

$(addprefix test-core-,$(CORE_VARIANTS) $(CORE_SWEEP_VARIANTS)): test-core-%:
	@$(CORE_BUILD) $(CORE_DIR)/$*/Vtb_core
	$(CORE_DIR)/$*/Vtb_core +test=core +seed=11 $(CORE_RUN) $(call COV_RUN,$@)
