# aperture combiner against the model's combiner, beat for beat and cycle for cycle, built with
# four, two and one apertures; a test that fails on the design runs in a target of its own,
# test-combine-<test>, which is listed in KNOWN_FAIL as well

COMBINE_TESTS := skew silent alternate stop jump late disabled restart reset reset-events
COMBINE_KNOWN_FAIL :=

COMBINE_DIR := $(BUILD)/combine
COMBINE_VARIANTS := n4 n2 n1
COMBINE_APERTURES_n4 := 4
COMBINE_APERTURES_n2 := 2
COMBINE_APERTURES_n1 := 1
COMBINE_SEED_n4 := 1
COMBINE_SEED_n2 := 2
COMBINE_SEED_n1 := 3

# a silent, alternating or stopped aperture needs a second one
COMBINE_TESTS_n4 := $(COMBINE_TESTS)
COMBINE_TESTS_n2 := $(COMBINE_TESTS)
COMBINE_TESTS_n1 := $(filter-out silent alternate stop,$(COMBINE_TESTS))

# runs as build:seed:test
combine_runs = $(foreach v,$(COMBINE_VARIANTS),$(addprefix $(v):$(COMBINE_SEED_$(v)):,\
	$(filter $(1),$(COMBINE_TESTS_$(v)))))

TESTS += test-combine $(addprefix test-combine-,$(COMBINE_KNOWN_FAIL))
KNOWN_FAIL += $(addprefix test-combine-,$(COMBINE_KNOWN_FAIL))

COMBINE_BINS := $(foreach v,$(COMBINE_VARIANTS),$(COMBINE_DIR)/$(v)/Vtb_combine)

$(COMBINE_DIR)/%/Vtb_combine: rtl/apz_combine.f $(shell cat rtl/apz_combine.f) dv/tb/combine/tb_combine.sv \
		dv/tb/combine/tb_combine_tests.svh dv/tb/apz_model_pkg.sv $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(COMBINE_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) -GN_APERTURE=$(COMBINE_APERTURES_$*) --top-module tb_combine \
		-Mdir $(COMBINE_DIR)/$* -Idv/tb/combine -o Vtb_combine -f rtl/apz_combine.f \
		dv/tb/apz_model_pkg.sv dv/tb/combine/tb_combine.sv $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(COMBINE_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(COMBINE_DIR)/$*.build.log; false)

$(call RESULT,test-combine $(addprefix test-combine-,$(COMBINE_KNOWN_FAIL))): $(COMBINE_BINS)

# each run prints the cases of the model that its beats reached and fails when one that the test
# is meant to reach was not
combine_run = status=0; for run in $(1); do \
		build=$${run%%:*}; rest=$${run\#*:}; seed=$${rest%%:*}; test=$${rest\#*:}; \
		log=$(COMBINE_DIR)/$$build/$$test.log; \
		$(COMBINE_DIR)/$$build/Vtb_combine +test=$$test +seed=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 $(call COV_RUN,$(2).$$build.$$test) >$$log 2>&1 || status=1; \
		echo "combiner $$build $$test: $$(grep -E '^[0-9]+ passed' $$log || echo 'no summary')"; \
		grep -E '^(intended|FAIL|[0-9]+ beats)' $$log | head -n 20 | sed 's/^/  /'; \
	done; exit $$status

.PHONY: test-combine $(addprefix test-combine-,$(COMBINE_TESTS))

test-combine: $(COMBINE_BINS)
	@$(call combine_run,$(call combine_runs,$(filter-out $(COMBINE_KNOWN_FAIL),$(COMBINE_TESTS))),$@)

$(addprefix test-combine-,$(COMBINE_TESTS)): test-combine-%: $(COMBINE_BINS)
	@$(call combine_run,$(call combine_runs,$*),$@)
