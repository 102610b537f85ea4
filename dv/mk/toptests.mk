# top-level tests on the top-level testbench binary, each chosen by +test=NAME; a test that fails
# on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_TESTS := decode axi-stall resets errors lock-time throughput
TOP_TESTS_KNOWN_FAIL :=

TESTS += test-top-smoke $(addprefix test-top-,$(TOP_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_TESTS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_TESTS))): $(TOP_DIR)/Vtb_top

$(TOP_DIR)/Vtb_top: $(wildcard dv/tb/top/tb_top_*.svh)

.PHONY: $(addprefix test-top-,$(TOP_TESTS))
$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	@mkdir -p $(BUILD) && flock $(TOP_DIR).lock $(MAKE) --no-print-directory $(TOP_DIR)/Vtb_top
	$(TOP_DIR)/Vtb_top +test=$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2
