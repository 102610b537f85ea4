# M = 128 corner cases and job changes on the top-level testbench binary, each chosen by
# +test=NAME; a test that fails on the design stays in TESTS and is listed in KNOWN_FAIL as well

TOP_JOBS_TESTS := errors-128 errors-128-sync errors-128-stall jobs jobs-64 jobs-abort jobs-flush
TOP_JOBS_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_JOBS_TESTS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_JOBS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_JOBS_TESTS))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_JOBS_TESTS))
$(addprefix test-top-,$(TOP_JOBS_TESTS)): test-top-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)
