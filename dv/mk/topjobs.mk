# M = 128 corner cases and job changes on the top-level testbench binary, each chosen by
# +test=NAME; a test that fails on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_JOBS_TESTS := errors-128 errors-128-sync errors-128-stall jobs jobs-64 jobs-abort jobs-flush
TOP_JOBS_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_JOBS_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_JOBS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_JOBS_TESTS))): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,$(TOP_JOBS_TESTS)))

# an abort meeting a codeword whose decode has ended while its record waits for the DMA, held on
# its write responses and by a full ring, each on two seeds
TOP_ABORT_DECODED_RUNS := bresp:31 ring:32
TOP_ABORT_DECODED_KNOWN_FAIL :=

TESTS += test-top-abort-decoded
KNOWN_FAIL += $(TOP_ABORT_DECODED_KNOWN_FAIL)
$(call RESULT,test-top-abort-decoded): $(TOP_DIR)/Vtb_top

.PHONY: test-top-abort-decoded
test-top-abort-decoded:
	$(TOP_BINARY)
	@status=0; for r in $(TOP_ABORT_DECODED_RUNS); do \
		h=$${r%%:*}; s=$${r##*:}; echo "abort-decoded, hold $$h, seed $$s"; \
		$(TOP_DIR)/Vtb_top +test=abort-decoded +hold=$$h +seed=$$s +verilator+seed+$$s \
			+verilator+rand+reset+2 $(call COV_RUN,$@.$$h.$$s) || status=1; \
	done; exit $$status
