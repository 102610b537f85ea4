# aperture combining at the top level, each chosen by +test=ap-NAME on the top-level testbench
# binary, and one decode in the build of two apertures; a test that fails on the design stays in
# TESTS and is listed in KNOWN_FAIL as well

TOP_AP_TESTS := skew gain silent jump burst deadtime jobs restart throughput lock-time
TOP_AP_KNOWN_FAIL :=

# the aperture driver is part of every build of the testbench
TOP_TB += dv/tb/top/apz_tb_ap_source.sv
$(TOP_DIR)/Vtb_top $(BUILD)/top_n2/Vtb_top: dv/tb/top/apz_tb_ap_source.sv dv/tb/top/tb_top_ap.svh

TESTS += $(addprefix test-top-ap-,$(TOP_AP_TESTS)) test-top-ap-n2
KNOWN_FAIL += $(addprefix test-top-ap-,$(TOP_AP_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-ap-,$(TOP_AP_TESTS))): $(TOP_DIR)/Vtb_top
$(call RESULT,test-top-ap-n2): $(BUILD)/top_n2/Vtb_top

.PHONY: $(addprefix test-top-ap-,$(TOP_AP_TESTS)) test-top-ap-n2
$(addprefix test-top-ap-,$(TOP_AP_TESTS)): test-top-ap-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=ap-$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)

# the skew decode with two apertures
test-top-ap-n2:
	@mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(BUILD)/top_n2/Vtb_top
	$(BUILD)/top_n2/Vtb_top +test=ap-skew +seed=12 +verilator+seed+12 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)
