# sync tests on the top-level testbench binary: slips in LOCK, the input switch, lock from clean
# input at every M and loss under erasure bursts; a test that fails on the design stays in TESTS
# and is listed in KNOWN_FAIL as well

TOP_SYNC_TESTS := slip-m16 slip-m128-early slip-m128-late loopback-switch lock-time-m32 lock-time-m64 lock-time-m128 sync-loss
TOP_SYNC_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_SYNC_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_SYNC_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_SYNC_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_SYNC_TESTS)))
