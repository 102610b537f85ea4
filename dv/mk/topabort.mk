# aborts that meet codewords of the aborted job still waiting in the channel store behind a long
# decode: a second abort of the next job, a codeword of the previous job in front, and an abort of
# an id that no codeword carries; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_ABORT_TESTS := abort-twice abort-behind abort-other
TOP_ABORT_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_ABORT_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_ABORT_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_ABORT_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_ABORT_TESTS)))
