# the limit of 8 outstanding write bursts, reached by holding the responses through soft resets and
# left one response at a time, some of them errors; a test that fails on the design stays in TESTS
# and is listed in KNOWN_FAIL as well

TOP_BURST_TESTS := burst-limit
TOP_BURST_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_BURST_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_BURST_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_BURST_TESTS))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_BURST_TESTS))
$(addprefix test-top-,$(TOP_BURST_TESTS)): test-top-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)
