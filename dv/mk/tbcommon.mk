# reusable testbench components: stream source and sink, axi4 write slave with its protocol
# checker, apb driver and watchdog, with a self-test and negative runs of the checker

TESTS += test-tb-common

TBCOMMON_DIR := $(BUILD)/tbcommon
TBCOMMON_SRCS := dv/tb/common/apz_tb_pkg.sv dv/tb/common/apz_tb_watchdog.sv \
	dv/tb/common/apz_tb_stream_source.sv dv/tb/common/apz_tb_axis_source.sv \
	dv/tb/common/apz_tb_frame_source.sv dv/tb/common/apz_tb_axis_sink.sv \
	dv/tb/common/apz_tb_axi_check.sv dv/tb/common/apz_tb_axi_slave.sv \
	dv/tb/common/apz_tb_apb_driver.sv
TBCOMMON_NEGATIVE := wlast_early:wlast.not.on.beat wlast_missing:wlast.not.on.beat \
	wlast_ahead:wlast.not.on.beat aw_drop:awvalid.dropped w_change:write.payload.changed \
	cross_4k:crosses.a.4.KiB early_response:response.before.the.last

$(TBCOMMON_DIR)/Vtb_common_selftest: $(TBCOMMON_SRCS) dv/tb/common/tb_common_selftest.sv
	mkdir -p $(TBCOMMON_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_common_selftest -Mdir $(TBCOMMON_DIR) \
		-o Vtb_common_selftest $(TBCOMMON_SRCS) dv/tb/common/tb_common_selftest.sv \
		>$(TBCOMMON_DIR).build.log 2>&1 || (tail -n 30 $(TBCOMMON_DIR).build.log; false)

$(call RESULT,test-tb-common): $(TBCOMMON_DIR)/Vtb_common_selftest

# a negative run passes only when the run fails and the named rule is the first one reported
test-tb-common: $(TBCOMMON_DIR)/Vtb_common_selftest
	@status=0; \
	$< +verilator+seed+7 +verilator+rand+reset+2 $(call COV_RUN,$@) >$(TBCOMMON_DIR)/positive.log 2>&1 || status=1; \
	echo "tb-common positive: $$(grep -E '^[0-9]+ passed' $(TBCOMMON_DIR)/positive.log || echo 'no summary')"; \
	for n in $(TBCOMMON_NEGATIVE); do \
		run=$${n%%:*}; rule=$${n#*:}; log=$(TBCOMMON_DIR)/negative_$$run.log; \
		if $< +negative=$$run +verilator+seed+7 +verilator+rand+reset+2 \
				$(call COV_RUN,$@.$$run) >$$log 2>&1; then \
			echo "tb-common negative $$run: FAIL, the run passed"; status=1; \
		elif grep -m1 "FAIL" $$log | grep -q "FAIL axi: .*$$rule"; then \
			echo "tb-common negative $$run: checker fired: $$(grep -m1 'FAIL axi' $$log)"; \
		else \
			echo "tb-common negative $$run: FAIL, expected rule not reported"; status=1; \
		fi; \
	done; exit $$status
