# requests that meet in one cycle on the top-level testbench binary: JOB_CMD and CTRL.SOFT_RESET
# in the commit cycle of a codeword, INJ_CMD next to the end of a soft reset, and RING_RD_IDX while
# the DMA waits on a full ring; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_COLLIDE_TESTS := collide-jobs collide-soft collide-inj collide-ring
TOP_COLLIDE_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_COLLIDE_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_COLLIDE_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_COLLIDE_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_COLLIDE_TESTS)))
