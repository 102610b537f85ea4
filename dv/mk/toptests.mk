# top-level tests on the top-level testbench binary, each chosen by +test=NAME; a test that fails
# on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_TESTS := decode axi-stall resets errors lock-time throughput loopback
TOP_TESTS_KNOWN_FAIL :=

TOP_ALL := smoke $(TOP_TESTS)
TESTS += $(addprefix test-top-,$(TOP_ALL))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_TESTS_KNOWN_FAIL))

$(TOP_DIR)/Vtb_top: $(wildcard dv/tb/top/tb_top_*.svh)

# the tests share the binary, so its build is serialized when they run in parallel
TOP_BINARY = @mkdir -p $(BUILD) && flock $(TOP_DIR).lock $(MAKE) --no-print-directory $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_ALL))
test-top-smoke:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=smoke +verilator+seed+7 +verilator+rand+reset+2

$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2
