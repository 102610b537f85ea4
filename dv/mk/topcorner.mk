# corner cases on the top-level testbench binary: symbols over NZ_MAX, erasure bursts, bursts
# over markers with slips, and the encoder; a test that fails on the design stays in TESTS and
# is listed in KNOWN_FAIL as well

TOP_CORNER_TESTS := overflow overflow-m32 erasure sync-burst encoder encoder-modes
TOP_CORNER_KNOWN_FAIL :=
TOP_CORNER_ARGS_overflow-m32 := +test=overflow +mode=1

# the overflow test at M = 16 also runs in the builds at the ends of the NZ_MAX range
TOP_CORNER_PARAM_TESTS := overflow-nz2:low overflow-nz8:high
TOP_CORNER_PARAM_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_CORNER_TESTS) \
	$(foreach t,$(TOP_CORNER_PARAM_TESTS),$(firstword $(subst :, ,$(t)))))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_CORNER_KNOWN_FAIL) $(TOP_CORNER_PARAM_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_CORNER_TESTS))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_CORNER_TESTS))
$(addprefix test-top-,$(TOP_CORNER_TESTS)): test-top-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top $(or $(TOP_CORNER_ARGS_$*),+test=$*) +seed=11 +verilator+seed+11 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)

define TOP_CORNER_PARAM_RULE
$(call RESULT,test-top-$(1)): $(BUILD)/top_$(2)/Vtb_top
.PHONY: test-top-$(1)
test-top-$(1):
	@mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(BUILD)/top_$(2)/Vtb_top
	$(BUILD)/top_$(2)/Vtb_top +test=overflow +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$$(call COV_RUN,test-top-$(1))
endef
$(foreach t,$(TOP_CORNER_PARAM_TESTS),$(eval $(call TOP_CORNER_PARAM_RULE,$(firstword \
	$(subst :, ,$(t))),$(lastword $(subst :, ,$(t))))))
