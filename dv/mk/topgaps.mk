# cycles and outcomes of the interface specification placed from the ports on the top-level
# testbench binary: the cycle from which a soft reset, an error response and a response timeout
# stop new bursts and clear the write strobes, responses after their burst timed out, marker hits
# completed by the last beat of a codeword, re-acquisitions in FLYWHEEL and the lock time after two
# slips one frame apart; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_GAPS_TESTS := soft-halt-cycle bresp-halt-cycle late-okay hit-last-beat timeout-halt-cycle \
	flywheel-verify
TOP_GAPS_KNOWN_FAIL :=

# the second slip 5 beats late again, or 5 beats early back to the old position
TOP_GAPS_SLIPS := second-slip-late second-slip-back
TOP_GAPS_SLIP_late := 5
TOP_GAPS_SLIP_back := -5
TOP_GAPS_SLIPS_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_GAPS_TESTS) $(TOP_GAPS_SLIPS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_GAPS_KNOWN_FAIL) $(TOP_GAPS_SLIPS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_GAPS_TESTS) $(TOP_GAPS_SLIPS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_GAPS_TESTS)))

.PHONY: $(addprefix test-top-,$(TOP_GAPS_SLIPS))
$(addprefix test-top-,$(TOP_GAPS_SLIPS)): test-top-second-slip-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=second-slip +second=$(TOP_GAPS_SLIP_$*) +seed=11 +verilator+seed+11 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)
