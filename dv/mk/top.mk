# whole design: lint and elab, and the top-level testbench binary that every top-level test runs

LINT_TOPS += apz_scppm:rtl/apz_scppm.f

TOP_DIR := $(BUILD)/top
TOP_TB := dv/tb/apz_model_pkg.sv $(TBCOMMON_SRCS) dv/tb/top/tb_top.sv dv/tb/top/apz_soft_check.sv \
	dv/tb/top/apz_record_check.sv $(COV_BIND)
TOP_RTL := $(shell cat rtl/apz_scppm.f 2>/dev/null)

# the testbench module compiles to one C++ file of about 18 MB, which gcc had not finished after 47
# minutes at -O1, while the whole top builds in about 3 minutes at -O0
TOP_FLAGS := $(subst OPT_FAST=$(VSIM_OPT),OPT_FAST=-O0,$(VSIM_FLAGS))
ifeq ($(COVERAGE),1)
TOP_FLAGS += dv/cov/apz_cov_top.vlt
endif

$(TOP_DIR)/Vtb_top: $(TOP_TB) rtl/apz_pkg.sv rtl/apz_scppm.sv $(TOP_RTL) $(MODEL_SRCS) \
		$(wildcard dv/cov/*.vlt)
	mkdir -p $(TOP_DIR)
	$(VERILATOR) $(TOP_FLAGS) --top-module tb_top -Mdir $(TOP_DIR) -o Vtb_top \
		-f rtl/apz_scppm.f $(TOP_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(TOP_DIR).build.log 2>&1 \
		|| (tail -n 30 $(TOP_DIR).build.log; false)
