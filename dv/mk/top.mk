# whole design: lint and elab, and a loopback test of the wired top (reset, apb, encoder frames
# through the internal loopback to lock and status records); TOP_RUN_ARGS=+trace follows codewords

LINT_TOPS += apz_scppm:rtl/apz_scppm.f
TESTS += test-top-loopback

TOP_LOOPBACK_DIR := $(BUILD)/top_loopback
TOP_LOOPBACK_TB := dv/tb/common/apz_tb_pkg.sv dv/tb/common/apz_tb_watchdog.sv \
	dv/tb/common/apz_tb_axi_check.sv dv/tb/common/apz_tb_axi_slave.sv \
	dv/tb/common/apz_tb_apb_driver.sv dv/tb/apz_model_pkg.sv dv/tb/top/tb_top_loopback.sv

$(TOP_LOOPBACK_DIR)/Vtb_top_loopback: rtl/apz_scppm.f $(shell cat rtl/apz_scppm.f) $(TOP_LOOPBACK_TB) \
		$(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(TOP_LOOPBACK_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_top_loopback -Mdir $(TOP_LOOPBACK_DIR) -o Vtb_top_loopback \
		-f rtl/apz_scppm.f $(TOP_LOOPBACK_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(TOP_LOOPBACK_DIR).build.log 2>&1 \
		|| (tail -n 30 $(TOP_LOOPBACK_DIR).build.log; false)

$(call RESULT,test-top-loopback): $(TOP_LOOPBACK_DIR)/Vtb_top_loopback

.PHONY: test-top-loopback
test-top-loopback: $(TOP_LOOPBACK_DIR)/Vtb_top_loopback
	$< +seed=5 +verilator+seed+5 +verilator+rand+reset+2 $(TOP_RUN_ARGS)
