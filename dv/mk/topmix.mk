# random job sequences on the top-level testbench binary, through the loopback and on the slot
# input, each on its own seeds; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_MIX_SEEDS := 31 32 33
TOP_MIX_TESTS := $(foreach p,loopback slot,$(addprefix mix-$(p)-,$(TOP_MIX_SEEDS)))
TOP_MIX_KNOWN_FAIL := mix-slot-33

TESTS += $(addprefix test-top-,$(TOP_MIX_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_MIX_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_MIX_TESTS))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_MIX_TESTS))
$(addprefix test-top-,$(TOP_MIX_TESTS)): test-top-mix-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=mix +path=$(firstword $(subst -, ,$*)) +seed=$(lastword $(subst -, ,$*)) \
		+verilator+seed+$(lastword $(subst -, ,$*)) +verilator+rand+reset+2 $(call COV_RUN,$@)
