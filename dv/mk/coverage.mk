# line, branch and cover-point coverage of the design, merged from the data that every simulation
# run of the suite writes; a test that wrote no data fails the target

COV_DIR := $(BUILD)/coverage
COV_DAT_DIR := $(COV_DIR)/dat
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_LINE_TARGET := 90
COV_BRANCH_TARGET := 90

# cover points of the test plan, bound into the top level
COV_BIND := $(if $(filter 1,$(COVERAGE)),dv/cov/apz_cov_scppm.sv)

# run argument of a simulation binary: its coverage data file, named after the test and the run
COV_RUN = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DAT_DIR)/$(1).dat)

# a binary cannot create the folder of its data file
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COV_DAT_DIR))
endif

# tests that run no simulation binary
COV_NO_SIM := model-selftest test-smw-check test-ilv-check

.PHONY: coverage

ifneq ($(filter test,$(MAKECMDGOALS)),)
coverage: | test
endif
coverage:
	@test "$(COVERAGE)" = 1 || { echo "coverage: the builds were made with COVERAGE=$(COVERAGE)"; exit 1; }
	@$(call TIMED,mkdir -p $(COV_DIR) && python3 dv/cov/report.py --data $(COV_DAT_DIR) \
		--tests "$(filter-out $(COV_NO_SIM) $(KNOWN_FAIL),$(TESTS))" --exclusions $(COV_EXCLUSIONS) \
		--line-target $(COV_LINE_TARGET) --branch-target $(COV_BRANCH_TARGET) \
		--points dv/cov/apz_cov_scppm.sv --out $(COV_DIR))

# the aperture cover points over the runs of the aperture tests alone, once those have run; it
# fails on an aperture point that they did not hit, as the whole-suite target does
COV_AP_TESTS = $(filter-out $(KNOWN_FAIL),$(filter test-top-ap-%,$(TESTS)))

.PHONY: coverage-ap
coverage-ap:
	@test "$(COVERAGE)" = 1 || { echo "coverage-ap: the builds were made with COVERAGE=$(COVERAGE)"; exit 1; }
	@$(call TIMED,mkdir -p $(COV_DIR)/ap && python3 dv/cov/report.py --data $(COV_DAT_DIR) \
		--tests "$(COV_AP_TESTS)" --exclusions $(COV_EXCLUSIONS) --line-target 0 --branch-target 0 \
		--points dv/cov/apz_cov_scppm.sv --only cp_ap --out $(COV_DIR)/ap)
