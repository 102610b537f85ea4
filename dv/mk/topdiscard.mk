# a provisional codeword discarded while three accepted codewords wait behind a full ring, on the
# top-level testbench binary; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

# kind[-23]-kK-jJ at M = 16, rate 2/3 with -23, k silent beats ahead of frame 6:
#   move    j beats taken out of frame 6's provisional codeword move VERIFY to frame 7's marker
#   miss    j silent beats put into it make VERIFY miss at its check beat
#   revert  a false early hit in LOCK, j beats ahead of frame 8's marker, which reverts it
TOP_DISCARD_RUNS := move-k2-j1 move-k30-j20 move-23-k16-j1 move-23-k9-j20 miss-k2-j1 miss-k30-j8 \
	miss-23-k5-j1 miss-23-k24-j8 revert-k12-j16
TOP_DISCARD_KNOWN_FAIL :=

TOP_DISCARD_TESTS := $(addprefix test-top-discard-,$(TOP_DISCARD_RUNS))
TESTS += $(TOP_DISCARD_TESTS)
KNOWN_FAIL += $(addprefix test-top-discard-,$(TOP_DISCARD_KNOWN_FAIL))
$(call RESULT,$(TOP_DISCARD_TESTS)): $(TOP_DIR)/Vtb_top

TOP_DISCARD_WORDS = $(subst -, ,$(1))
TOP_DISCARD_VALUE = $(patsubst $(2)%,%,$(filter $(2)%,$(call TOP_DISCARD_WORDS,$(1))))

.PHONY: $(TOP_DISCARD_TESTS)
$(TOP_DISCARD_TESTS): test-top-discard-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=discard +kind=$(firstword $(call TOP_DISCARD_WORDS,$*)) \
		+rate=$(if $(filter 23,$(call TOP_DISCARD_WORDS,$*)),1,0) \
		+slip=$(call TOP_DISCARD_VALUE,$*,k) +shift=$(call TOP_DISCARD_VALUE,$*,j) +seed=11 \
		+verilator+seed+11 +verilator+rand+reset+2 $(call COV_RUN,$@)
