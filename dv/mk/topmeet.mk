# rules of the interface specification placed at the cycle of their event on the top-level
# testbench binary: an abort during a soft reset, a read-index write at the DMA's first full
# check, an injection arm in the first cycle after the datapath reset, and the meetings of a
# watchdog expiry or an abort with the end of a pass, of CTRL.ENABLE set and of a loopback switch
# with a commit, of JOB_CMD with FLUSH and PUSH with the commit of a provisional codeword, of a
# BRESP_TIMEOUT write with a last write beat and of WDOG_CYCLES writes with codewords in flight;
# a test that fails on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_MEET_TESTS := abort-soft ring-first inj-release abort-end wdog-end wdog-write wdog-zero enable-set \
	loopback-commit flush-provisional bresp-write
TOP_MEET_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_MEET_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_MEET_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_MEET_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_MEET_TESTS)))
