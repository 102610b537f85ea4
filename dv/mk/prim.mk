# shared primitives: maxstar against the model's table, secded, crc, fifo

TESTS += test-prim
LINT_TOPS += apz_maxstar:rtl/apz_prim.f apz_secded_enc:rtl/apz_prim.f apz_secded_dec:rtl/apz_prim.f
LINT_TOPS += apz_crc32_step:rtl/apz_prim.f apz_fifo:rtl/apz_prim.f apz_ram_1p:rtl/apz_prim.f
LINT_TOPS += apz_ram_1r1w:rtl/apz_prim.f

PRIM_DIR := $(BUILD)/prim

$(PRIM_DIR)/Vtb_prim: rtl/apz_prim.f $(shell cat rtl/apz_prim.f) dv/tb/prim/tb_prim.sv dv/tb/prim/apz_fifo_check.sv \
		dv/tb/apz_model_pkg.sv $(MODEL_SRCS)
	mkdir -p $(PRIM_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_prim -Mdir $(PRIM_DIR) -o Vtb_prim \
		-f rtl/apz_prim.f dv/tb/apz_model_pkg.sv dv/tb/prim/tb_prim.sv dv/tb/prim/apz_fifo_check.sv \
		$(abspath $(MODEL_SRCS)) -CFLAGS "-I$(abspath $(MODEL_INC))" >$(PRIM_DIR).build.log 2>&1 \
		|| (tail -n 30 $(PRIM_DIR).build.log; false)

$(call RESULT,test-prim): $(PRIM_DIR)/Vtb_prim

test-prim: $(PRIM_DIR)/Vtb_prim
	$(PRIM_DIR)/Vtb_prim +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@)
