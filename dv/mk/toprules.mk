# rules of the interface specification on the top-level testbench binary: CTRL.ENABLE cleared in
# mid-job and in the cycle of a commit, error responses discarded after a soft reset and counted
# before its release, injection arms across soft resets and of each memory, a soft reset held in its
# drain until the hard reset, a loss count of 0, sync before the first push, STATUS.BUSY of stored
# codewords, the encoder at a soft reset and a ring moved while empty; a test that fails on the
# design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_RULES_TESTS := enable-pause late-error inj-arm soft-stuck loss-zero sync-reset inj-own busy-fill \
	enc-soft resp-drain ring-move enable-commit
TOP_RULES_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_RULES_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_RULES_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_RULES_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_RULES_TESTS)))
