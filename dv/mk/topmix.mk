# random job sequences on the top-level testbench binary, through the loopback and on the slot
# input, each on its own seeds; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_MIX_SEEDS := 31 32 33 100 101 103 104 107 109 110 111 114 115 119 120 121 122 126 127 131 132 133 \
	134 135 137
TOP_MIX_TESTS := $(foreach p,loopback slot,$(addprefix mix-$(p)-,$(TOP_MIX_SEEDS)))
TOP_MIX_KNOWN_FAIL :=
# runs that must make a soft reset among the jobs run again after a reset that came among reruns
TOP_MIX_CHAIN := loopback-100 slot-31

TESTS += $(addprefix test-top-,$(TOP_MIX_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_MIX_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_MIX_TESTS))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_MIX_TESTS))
$(addprefix test-top-,$(TOP_MIX_TESTS)): test-top-mix-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=mix +path=$(firstword $(subst -, ,$*)) +seed=$(lastword $(subst -, ,$*)) \
		+verilator+seed+$(lastword $(subst -, ,$*)) +verilator+rand+reset+2 \
		$(if $(filter $*,$(TOP_MIX_CHAIN)),+mix_chain) $(call TOP_NOISE,$@) $(call COV_RUN,$@)

# wider mix outside ci: both paths on seeds 100 to 139, side by side on the job slots; a seed
# that fails here and passes on the design joins TOP_MIX_SEEDS
TOP_MIX_WIDE_SEEDS := $(shell seq 100 139)
TOP_MIX_WIDE_TESTS := $(foreach p,slot loopback,$(addprefix test-top-mix-$(p)-,$(TOP_MIX_WIDE_SEEDS)))
TOP_MIX_WIDE_ONLY := $(filter-out $(addprefix test-top-,$(TOP_MIX_TESTS)),$(TOP_MIX_WIDE_TESTS))
$(call RESULT,$(TOP_MIX_WIDE_TESTS)): $(TOP_DIR)/Vtb_top

# their coverage data are kept apart, so that make coverage counts the suite's runs only
.PHONY: mix-seeds $(TOP_MIX_WIDE_ONLY)
$(TOP_MIX_WIDE_ONLY): test-top-mix-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=mix +path=$(firstword $(subst -, ,$*)) +seed=$(lastword $(subst -, ,$*)) \
		+verilator+seed+$(lastword $(subst -, ,$*)) +verilator+rand+reset+2 \
		$(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(BUILD)/mix-seeds/$@.dat)

# a seed without a result counts as failed
mix-seeds:
	@if [[ -n "$(DRY_RUN)" ]]; then $(MAKE) --no-print-directory -k $(call RESULT,$(TOP_MIX_WIDE_TESTS)); exit; fi; \
	start=$$SECONDS; status=0; mkdir -p $(BUILD)/logs $(BUILD)/mix-seeds; \
	rm -f $(call RESULT,$(TOP_MIX_WIDE_TESTS)); \
	$(MAKE) --no-print-directory -k $(call RESULT,$(TOP_MIX_WIDE_TESTS)) >$(BUILD)/logs/$@-builds.log 2>&1; \
	for path in slot loopback; do \
		run=0; passed=0; failed=(); \
		for seed in $(TOP_MIX_WIDE_SEEDS); do \
			result=; read -r result seconds 2>/dev/null <$(BUILD)/logs/test-top-mix-$$path-$$seed.result; \
			[[ -n $$result ]] && run=$$((run + 1)); \
			if [[ $$result == PASS ]]; then passed=$$((passed + 1)); else failed+=($$seed); fi; \
		done; \
		logs=$$(printf "$(BUILD)/logs/test-top-mix-$$path-%s.log " $(TOP_MIX_WIDE_SEEDS)); \
		three=$$(cat $$logs 2>/dev/null | grep -c "^mix: 3 soft resets"); \
		chain=$$(cat $$logs 2>/dev/null | grep -c "reruns of reruns reached"); \
		echo "$$path: $(words $(TOP_MIX_WIDE_SEEDS)) seeds, $$run run, $$passed passed, $${#failed[@]} failed, $$three with three soft resets, $$chain with a reset among reruns of reruns"; \
		for seed in $${failed[@]}; do \
			echo "  FAIL test-top-mix-$$path-$$seed, log $(BUILD)/logs/test-top-mix-$$path-$$seed.log"; \
		done; \
		[[ $${#failed[@]} -eq 0 ]] || status=1; \
	done; \
	echo "$@: $$((SECONDS - start)) s"; exit $$status
