# iteration controller with behavioral siso, channel-store and dma models, at 8, 4 and 16 engines

TESTS += test-iterctl test-iterctl-edges
LINT_TOPS += apz_iterctl:rtl/apz_iterctl.f

ITERCTL_DIR := $(BUILD)/iterctl
ITERCTL_VARIANTS := n8 n4 n16
ITERCTL_DEFINES_n8 :=
ITERCTL_DEFINES_n4 := +define+APZ_N_OUTER=4
ITERCTL_DEFINES_n16 := +define+APZ_N_OUTER=16

$(ITERCTL_DIR)/%/Vtb_iterctl: rtl/apz_iterctl.f $(shell cat rtl/apz_iterctl.f) dv/tb/iterctl/tb_iterctl.sv \
		dv/tb/iterctl/tb_iterctl_edges.svh
	mkdir -p $(ITERCTL_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(ITERCTL_DEFINES_$*) --top-module tb_iterctl -Mdir $(ITERCTL_DIR)/$* \
		-Idv/tb/iterctl -o Vtb_iterctl -f rtl/apz_iterctl.f dv/tb/iterctl/tb_iterctl.sv >$(ITERCTL_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(ITERCTL_DIR)/$*.build.log; false)

$(call RESULT,test-iterctl): $(foreach v,$(ITERCTL_VARIANTS),$(ITERCTL_DIR)/$(v)/Vtb_iterctl)
$(call RESULT,test-iterctl-edges): $(ITERCTL_DIR)/n8/Vtb_iterctl

test-iterctl: $(foreach v,$(ITERCTL_VARIANTS),$(ITERCTL_DIR)/$(v)/Vtb_iterctl)
	@status=0; for v in $(ITERCTL_VARIANTS); do \
		echo "iteration controller build $$v"; \
		$(ITERCTL_DIR)/$$v/Vtb_iterctl +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status

# stops in the cycles where a pass is checked, and sisos that never answer a cancel
.PHONY: test-iterctl-edges
test-iterctl-edges: $(ITERCTL_DIR)/n8/Vtb_iterctl
	$< +edges +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@)
