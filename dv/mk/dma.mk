# output dma: ring records, axi4 protocol, errors and soft reset against a behavioural slave

DMA_EDGE_TESTS := test-dma-soft-status test-dma-soft-resp test-dma-soft-resp-9
TESTS += test-dma $(DMA_EDGE_TESTS)
LINT_TOPS += apz_dma:rtl/apz_dma.f

DMA_DIR := $(BUILD)/dma
DMA_TB := dv/tb/dma/tb_dma_slave.sv dv/tb/dma/tb_dma_axi_check.sv dv/tb/dma/tb_dma.sv
DMA_INCLUDES := dv/tb/dma/tb_dma_edges.svh
DMA_TESTS := basic random full stall axi_err soft soft_late timeout timeout_lowered

$(DMA_DIR)/Vtb_dma: rtl/apz_dma.f $(shell cat rtl/apz_dma.f) $(DMA_TB) $(DMA_INCLUDES)
	mkdir -p $(DMA_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dma -Mdir $(DMA_DIR) -o Vtb_dma -Idv/tb/dma \
		-f rtl/apz_dma.f $(DMA_TB) >$(DMA_DIR).build.log 2>&1 \
		|| (tail -n 30 $(DMA_DIR).build.log; false)

$(call RESULT,test-dma $(DMA_EDGE_TESTS)): $(DMA_DIR)/Vtb_dma

test-dma: $(DMA_DIR)/Vtb_dma
	@status=0; for t in $(DMA_TESTS); do \
		$(DMA_DIR)/Vtb_dma +test=$$t +seed=7 +verilator+seed+7 +verilator+rand+reset+2 $(call COV_RUN,$@.$$t) \
			>$(DMA_DIR)/$$t.log 2>&1 || status=1; \
		echo "dma $$t: $$(grep -E '^[0-9]+ passed' $(DMA_DIR)/$$t.log || echo 'no summary')"; \
	done; exit $$status

# soft resets while the data responses of a record are owed. Seed 1 commits records in the reset
# cycles, seed 9 one after the release and both cancel status writes sent with cleared strobes.
test-dma-soft-status: $(DMA_DIR)/Vtb_dma
	@for seed in 9 1; do \
		$(DMA_DIR)/Vtb_dma +test=soft_status +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
			$(call COV_RUN,$@.$$seed) || exit 1; \
	done

# soft resets from three cycles before to two after the last data response of a record. Seed 2
# commits records in the reset cycles.
test-dma-soft-resp: $(DMA_DIR)/Vtb_dma
	@for seed in 5 2; do \
		$(DMA_DIR)/Vtb_dma +test=soft_resp +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
			$(call COV_RUN,$@.$$seed) || exit 1; \
	done

test-dma-soft-resp-9: $(DMA_DIR)/Vtb_dma
	$(DMA_DIR)/Vtb_dma +test=soft_resp +seed=9 +verilator+seed+9 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)
