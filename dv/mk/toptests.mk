# top-level tests on the top-level testbench binary, each chosen by +test=NAME; a test that fails
# on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_TESTS := decode axi-stall resets errors lock-time throughput loopback cancel axi-err \
	bresp-timeout ring-full irq loopback-stall
TOP_TESTS_KNOWN_FAIL :=

# decode at every PPM order and rate, on the slot input and through the loopback: M = 16 at
# rate 2/3 only (rate 1/2 is covered above), the others at both rates in one run
TOP_MODES_RUNS := slot-16 slot-32 slot-64 slot-128 loopback-16 loopback-32 loopback-64 loopback-128
TOP_MODES_ARGS_16 := +mode=0 +rate=1
TOP_MODES_ARGS_32 := +mode=1 +rate=2
TOP_MODES_ARGS_64 := +mode=2 +rate=2
TOP_MODES_ARGS_128 := +mode=3 +rate=2

# the smoke test from random initial states
TOP_INIT_SEEDS := 1 2 3 4 5 6

# builds at the ends of the parameter ranges, each running the modes test at M = 16, both rates
TOP_PARAM_BUILDS := low high
TOP_PARAM_FLAGS := $(TOP_FLAGS)
TOP_PARAM_DEFINES_low := +define+APZ_NZ_MAX=2 +define+APZ_LLR_W=5 +define+APZ_N_OUTER=4
TOP_PARAM_DEFINES_high := +define+APZ_NZ_MAX=8 +define+APZ_LLR_W=8 +define+APZ_N_OUTER=16

TOP_ALL := smoke $(TOP_TESTS) cancel-128 $(addprefix modes-,$(TOP_MODES_RUNS)) init \
	$(addprefix params-,$(TOP_PARAM_BUILDS))
TESTS += $(addprefix test-top-,$(TOP_ALL))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_TESTS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(filter-out params-%,$(TOP_ALL)))): $(TOP_DIR)/Vtb_top
$(foreach b,$(TOP_PARAM_BUILDS),$(call RESULT,test-top-params-$(b))): \
	$(BUILD)/logs/test-top-params-%.result: $(BUILD)/top_%/Vtb_top

$(TOP_DIR)/Vtb_top: $(wildcard dv/tb/top/tb_top_*.svh)

.PHONY: $(addprefix test-top-,$(TOP_ALL)) test-top-modes
$(eval $(call TOP_PLAIN_RULE,$(TOP_TESTS)))

test-top-smoke:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=smoke +verilator+seed+7 +verilator+rand+reset+2 $(call COV_RUN,$@)

# the watchdog case of the cancel test at M = 128
test-top-cancel-128:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=cancel +mode=3 +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)

test-top-modes: $(addprefix test-top-modes-,$(TOP_MODES_RUNS))

$(addprefix test-top-modes-,$(TOP_MODES_RUNS)): test-top-modes-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=modes +path=$(firstword $(subst -, ,$*)) \
		$(TOP_MODES_ARGS_$(lastword $(subst -, ,$*))) +seed=13 +verilator+seed+13 \
		+verilator+rand+reset+2 $(call TOP_NOISE,$@) $(call COV_RUN,$@)

test-top-init:
	$(TOP_BINARY)
	@for s in $(TOP_INIT_SEEDS); do \
		echo "smoke from random initial state, seed $$s"; \
		$(TOP_DIR)/Vtb_top +test=smoke +verilator+seed+$$s +verilator+rand+reset+2 \
			$(call COV_RUN,$@.$$s) || exit 1; \
	done

$(foreach b,$(TOP_PARAM_BUILDS),$(BUILD)/top_$(b)/Vtb_top): $(BUILD)/top_%/Vtb_top: $(TOP_TB) \
		rtl/apz_pkg.sv rtl/apz_scppm.sv $(TOP_RTL) $(MODEL_SRCS) $(wildcard dv/tb/top/tb_top_*.svh) \
		$(wildcard dv/cov/*.vlt)
	mkdir -p $(BUILD)/top_$*
	$(TOP_BUILD_LOCK) $(VERILATOR) $(TOP_PARAM_FLAGS) $(TOP_PARAM_DEFINES_$*) --top-module tb_top \
		-Mdir $(BUILD)/top_$* \
		-o Vtb_top -f rtl/apz_scppm.f $(TOP_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(BUILD)/top_$*.build.log 2>&1 \
		|| (tail -n 30 $(BUILD)/top_$*.build.log; false)

$(addprefix test-top-params-,$(TOP_PARAM_BUILDS)): test-top-params-%:
	@mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(BUILD)/top_$*/Vtb_top
	$(BUILD)/top_$*/Vtb_top +test=modes +path=slot +mode=0 +rate=2 +seed=17 +verilator+seed+17 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)

# resets, the first codeword, ECC injection and late stops; test-top-soft-reset runs on several
# seeds, and test-top-ecc and test-top-cancel-late run at M = 16 and 128
TOP_RESET_TESTS := reset first-cw cancel-late
TOP_RESET_ALL := $(TOP_RESET_TESTS) soft-reset ecc ecc-128 cancel-late-128
TOP_RESET_KNOWN_FAIL :=
TOP_SOFT_RESET_SEEDS := 21 22 23

TESTS += $(addprefix test-top-,$(TOP_RESET_ALL))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_RESET_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_RESET_ALL))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_RESET_ALL))
$(eval $(call TOP_PLAIN_RULE,$(TOP_RESET_TESTS)))

test-top-soft-reset:
	$(TOP_BINARY)
	@for s in $(TOP_SOFT_RESET_SEEDS); do \
		echo "soft-reset, seed $$s"; \
		$(TOP_DIR)/Vtb_top +test=soft-reset +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
			$(call TOP_NOISE,$@) $(call COV_RUN,$@.$$s) || exit 1; \
	done

test-top-ecc:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=ecc +seed=11 +verilator+seed+11 +verilator+rand+reset+2 $(call COV_RUN,$@)

test-top-ecc-128:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=ecc +mode=3 +seed=11 +verilator+seed+11 +verilator+rand+reset+2 $(call COV_RUN,$@)

test-top-cancel-late-128:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=cancel-late +mode=3 +seed=11 +verilator+seed+11 +verilator+rand+reset+2 $(call COV_RUN,$@)

# the smoke test and the modes test at M = 16 in the builds of one and two apertures
TOP_APERTURE_BUILDS := n1 n2
TOP_APERTURE_TESTS := $(foreach b,$(TOP_APERTURE_BUILDS),smoke-$(b) modes-slot-16-$(b))

TESTS += $(addprefix test-top-,$(TOP_APERTURE_TESTS))
$(foreach b,$(TOP_APERTURE_BUILDS),$(eval $(call RESULT,test-top-smoke-$(b) \
	test-top-modes-slot-16-$(b)): $(BUILD)/top_$(b)/Vtb_top))

.PHONY: $(addprefix test-top-,$(TOP_APERTURE_TESTS))
$(addprefix test-top-smoke-,$(TOP_APERTURE_BUILDS)): test-top-smoke-%:
	@mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(BUILD)/top_$*/Vtb_top
	$(BUILD)/top_$*/Vtb_top +test=smoke +verilator+seed+7 +verilator+rand+reset+2 $(call COV_RUN,$@)

$(addprefix test-top-modes-slot-16-,$(TOP_APERTURE_BUILDS)): test-top-modes-slot-16-%:
	@mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(BUILD)/top_$*/Vtb_top
	$(BUILD)/top_$*/Vtb_top +test=modes +path=slot $(TOP_MODES_ARGS_16) +seed=13 +verilator+seed+13 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)

# the release 1.0 top-level suite, every test of the top*.mk fragments but the aperture tests, in
# the build of one aperture. Its logs and results go to build/n1 apart from the suite's, and its
# binary and locks are those of the tests above.
TOP_SUITE := $(filter-out test-top-ap-% $(addprefix test-top-,$(TOP_APERTURE_TESTS)), \
	$(filter test-top-%,$(TESTS)))

.PHONY: top-suite top-suite-n1
top-suite:
	@$(call TIMED,$(call run_suite,$(TOP_SUITE)))

top-suite-n1:
	@$(MAKE) --no-print-directory BUILD=$(BUILD)/n1 TOP_N_APERTURE=1 TOP_DIR=$(BUILD)/top_n1 \
		TOP_LOCK=$(abspath $(TOP_LOCK)) top-suite
