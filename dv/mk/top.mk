# whole design: lint and elab, and the top-level testbench binary that every top-level test runs

LINT_TOPS += apz_scppm:rtl/apz_scppm.f

# aperture inputs of the testbench build: the suite runs at the shipped four, and a build of fewer
# apertures has a folder of its own
TOP_N_APERTURE ?= 4
TOP_DIR := $(BUILD)/top$(if $(filter-out 4,$(TOP_N_APERTURE)),_n$(TOP_N_APERTURE))
# the tests that run a binary start its build under this lock, so that it is made once; set it to
# one file to share it between trees
TOP_LOCK ?= $(TOP_DIR).lock

# Top-level testbench builds made at once in one tree. gcc needs up to 8 GB for the coroutine of
# the testbench, which is also the longest compile of a build, so each build holds one of
# TOP_BUILDS lane locks, named after TOP_LOCK, from its verilator run to its link, and a TOP_LOCK
# shared between trees limits their builds together. The lanes are dealt out in this order, which
# is also the order in which make test wants the binaries.
TOP_BUILDS ?= 1
TOP_BUILD_ORDER = $(TOP_DIR)/Vtb_top $(filter-out $(TOP_DIR)/Vtb_top,$(BUILD)/top_high/Vtb_top \
	$(BUILD)/top_low/Vtb_top $(BUILD)/top_n2/Vtb_top $(BUILD)/top_n1/Vtb_top)
TOP_BUILD_LANE := 0
TOP_BUILD_LOCK = flock $(TOP_LOCK).build$(TOP_BUILD_LANE)

TOP_TB := dv/tb/apz_model_pkg.sv $(TBCOMMON_SRCS) dv/tb/top/tb_top.sv \
	dv/tb/top/apz_soft_bound_pkg.sv dv/tb/top/apz_soft_check.sv dv/tb/top/apz_record_check.sv \
	dv/tb/top/apz_live_bound_pkg.sv dv/tb/top/apz_live_check.sv \
	dv/tb/top/apz_ext_check.sv dv/tb/top/apz_binding_pkg.sv dv/tb/top/apz_binding_watch.sv \
	$(ILEAVE_CHECK) $(COV_BIND)
TOP_RTL := $(shell cat rtl/apz_scppm.f 2>/dev/null)

# Every test task is inlined into the dispatch block that calls it, and each of the testbench's
# TOP_TB_DISPATCH dispatch blocks becomes a coroutine of about 200,000 lines in a generated file of
# its own, which gcc compiles in reasonable time only at -O0. Those files alone are compiled at -O0,
# and they include the plain header because gcc rejects the precompiled one, which is made at -O1.
TOP_TB_DISPATCH := 4
TOP_TB_COROUTINE := Vtb_top_tb_top___eval_initial__TOP__tb_top__Vtiming__

# The verilated makefile stops before compiling unless exactly TOP_TB_DISPATCH generated files
# compare the test name, as the case of a dispatch block does, and each of them defines a
# testbench coroutine, because a dispatch coroutine that is missed compiles at -O1 and then takes
# the whole build time.
TOP_TB_FIND := APZ_TB_DEFINED := $$(shell grep -l -E "^VlCoroutine $(TOP_TB_COROUTINE)[0-9_]+\(.*\) *\{$$$$" *.cpp)
TOP_TB_CASE := APZ_TB_CASE := $$(shell grep -l -F "s == vlSelfRef.__PVT__test_name" /dev/null *.cpp)
TOP_TB_CHECK := $$(if $$(filter-out $$(APZ_TB_DEFINED),$$(APZ_TB_CASE)),$$(error \
	$$(filter-out $$(APZ_TB_DEFINED),$$(APZ_TB_CASE)) compare the test name outside a testbench \
	coroutine, so a dispatch block would compile at -O1),$$(if $$(filter-out $(TOP_TB_DISPATCH), \
	$$(words $$(APZ_TB_CASE))),$$(error $$(words $$(APZ_TB_CASE)) generated files hold the \
	dispatch coroutines ($$(APZ_TB_CASE)) against TOP_TB_DISPATCH = $(TOP_TB_DISPATCH) in \
	dv/mk/top.mk, so the files to compile at -O0 are not known)))
TOP_TB_OBJECTS := $$(APZ_TB_CASE:.cpp=.o)

TOP_FLAGS := $(VSIM_FLAGS) -GN_APERTURE=$(TOP_N_APERTURE) \
	--MAKEFLAGS \''--eval=$(TOP_TB_FIND)'\' \
	--MAKEFLAGS \''--eval=$(TOP_TB_CASE)'\' \
	--MAKEFLAGS \''--eval=$(TOP_TB_CHECK)'\' \
	--MAKEFLAGS \''--eval=$(TOP_TB_OBJECTS): private override OPT_FAST := -O0'\' \
	--MAKEFLAGS \''--eval=$(TOP_TB_OBJECTS): private VK_PCH_I_FAST := -include Vtb_top__pch.h'\'
ifeq ($(COVERAGE),1)
TOP_FLAGS += dv/cov/apz_cov_top.vlt
endif

# the tests share the binary, so its build is serialized when they run in parallel
TOP_BINARY = @mkdir -p $(BUILD) && flock $(TOP_LOCK) $(MAKE) --no-print-directory $(TOP_DIR)/Vtb_top

# runs with noise on the apertures that AP_CTRL leaves disabled, which must change nothing
TOP_NOISE_RUNS := test-top-decode test-top-sync-loss test-top-soft-reset test-top-modes-slot-32 \
	test-top-mix-slot-31 test-top-mix-loopback-32
TOP_NOISE = $(if $(filter $(1),$(TOP_NOISE_RUNS)),+ap_noise=40)

# a test that runs the testbench test of the same name on seed 11. Make searches no pattern rule
# for a phony target, and every test is phony, so each fragment instantiates this rule for its
# list of names instead: $(eval $(call TOP_PLAIN_RULE,names))
define TOP_PLAIN_RULE
.PHONY: $(addprefix test-top-,$(1))
$(addprefix test-top-,$(1)): test-top-%:
	$$(TOP_BINARY)
	$$(TOP_DIR)/Vtb_top +test=$$* +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$$(call TOP_NOISE,$$@) $$(call COV_RUN,$$@)
endef

$(TOP_DIR)/Vtb_top: $(TOP_TB) rtl/apz_pkg.sv rtl/apz_scppm.sv $(TOP_RTL) $(MODEL_SRCS) \
		$(wildcard dv/cov/*.vlt)
	mkdir -p $(TOP_DIR)
	$(TOP_BUILD_LOCK) $(VERILATOR) $(TOP_FLAGS) --top-module tb_top -Mdir $(TOP_DIR) -o Vtb_top \
		-f rtl/apz_scppm.f $(TOP_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(TOP_DIR).build.log 2>&1 \
		|| (tail -n 30 $(TOP_DIR).build.log; false)

# builds of fewer apertures for the tests that name them
$(BUILD)/top_n%/Vtb_top: $(TOP_TB) rtl/apz_pkg.sv rtl/apz_scppm.sv $(TOP_RTL) $(MODEL_SRCS) \
		$(wildcard dv/tb/top/tb_top_*.svh) $(wildcard dv/cov/*.vlt)
	mkdir -p $(@D)
	$(TOP_BUILD_LOCK) $(VERILATOR) $(filter-out -GN_APERTURE=%,$(TOP_FLAGS)) -GN_APERTURE=$* \
		--top-module tb_top -Mdir $(@D) -o Vtb_top -f rtl/apz_scppm.f $(TOP_TB) $(abspath $(MODEL_SRCS)) \
		-CFLAGS "-I$(abspath $(MODEL_INC))" >$(@D).build.log 2>&1 || (tail -n 30 $(@D).build.log; false)
