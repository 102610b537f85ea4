# an order change at the head job while the slot input is idle after the old job's last beat, on
# the top-level testbench binary; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_GAP_TESTS := jobs-gap
TOP_GAP_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_GAP_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_GAP_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_GAP_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_GAP_TESTS)))
