# whole design: lint and elab, and the top-level testbench binary that every top-level test runs

LINT_TOPS += apz_scppm:rtl/apz_scppm.f

TOP_DIR := $(BUILD)/top
TOP_TB := dv/tb/apz_model_pkg.sv $(TBCOMMON_SRCS) dv/tb/top/tb_top.sv \
	dv/tb/top/apz_soft_bound_pkg.sv dv/tb/top/apz_soft_check.sv dv/tb/top/apz_record_check.sv \
	$(COV_BIND)
TOP_RTL := $(shell cat rtl/apz_scppm.f 2>/dev/null)

# the initial block of the testbench, with every test task inlined into it, becomes one coroutine of
# about 340,000 lines at the head of the first testbench file, which gcc had not finished after 47
# minutes at -O1. That file alone is compiled at -O0, and it includes the plain header because gcc
# rejects the precompiled one, which is made at -O1.
TOP_TB_OBJECT := Vtb_top_tb_top__0.o

# the coroutine makes its file several times larger than any other generated file. The build stops
# before compiling when TOP_TB_OBJECT is not made from the largest, because a testbench change has
# then moved the coroutine into another file.
TOP_TB_CHECK := $$(if $$(filter $(TOP_TB_OBJECT:.o=.cpp),$$(firstword $$(shell ls -S *.cpp))),,\
	$$(error $(TOP_TB_OBJECT:.o=.cpp) is not the largest generated file and the initial-block \
	coroutine would compile at -O1. Set TOP_TB_OBJECT in dv/mk/top.mk to the object of the largest \
	.cpp in $(TOP_DIR)))

TOP_FLAGS := $(VSIM_FLAGS) \
	--MAKEFLAGS "'--eval=$(TOP_TB_OBJECT): private override OPT_FAST := -O0'" \
	--MAKEFLAGS "'--eval=$(TOP_TB_OBJECT): private VK_PCH_I_FAST := -include Vtb_top__pch.h'" \
	--MAKEFLAGS \''--eval=$(TOP_TB_CHECK)'\'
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
