# gate-level runs of the synthesized netlist, outside CI: make gate starts the netlist from unknown
# state in Icarus and checks the reset, make gate-decode runs the decode cases on the RTL and then
# on the netlist in Verilator, and make gate-decode-unit GATE_UNIT=<module> runs them with one
# unit's netlist in place of its RTL. GATE_NETLIST picks another netlist, and GATE_MEMORY caps
# each simulation process in bytes

GATE_SYN_DIR := $(BUILD)/syn/apz_scppm
GATE_NETLIST ?= $(GATE_SYN_DIR)/results/asap7/apz_scppm/base/1_2_yosys.v
GATE_DIR := $(BUILD)/gate
GATE_MEMORY ?= 12884901888
GATE_TIMEOUT ?= 3600
IVERILOG ?= iverilog
VVP ?= vvp

GATE_CELLS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
	SIMPLE_RVT_TT_201020.v AO_RVT_TT_201020.v OA_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	SEQ_RVT_TT_220101.v)
GATE_MACROS := $(wildcard dv/gate/apz_gate_*.v dv/gate/fake*.v)
GATE_LIMIT := prlimit --as=$(GATE_MEMORY)

.PHONY: gate gate-check gate-decode gate-decode-rtl gate-decode-netlist gate-decode-unit \
	gate-decode-unit-check

# the checks stop make -n as well, which expands a recipe but runs none of its lines, and a rule
# for the netlist gives the same message on any other path to it
GATE_NO_NETLIST := $(if $(filter file,$(origin GATE_NETLIST)),$(GATE_SYN_DIR) has no netlist. \
	Run make synth to make it,there is no netlist $(GATE_NETLIST))

gate-check:
	$(if $(FLOW_HOME),,$(error gate: FLOW_HOME is not set))
	$(if $(wildcard $(GATE_NETLIST)),,$(error gate: $(GATE_NO_NETLIST)))

$(GATE_NETLIST):
	$(error gate: $(GATE_NO_NETLIST))

# icarus prints "sorry" for cell timing paths it does not model; the netlist is simulated
# with zero delay, so these lines are dropped from the shown log
gate: gate-check
	@command -v $(IVERILOG) >/dev/null || { echo "gate: $(IVERILOG) not found"; exit 1; }
	@for cell in $(GATE_CELLS); do \
		test -f $$cell || { echo "gate: no cell model $$cell"; exit 1; }; \
	done
	@mkdir -p $(GATE_DIR)
	@echo "gate: compiling $(GATE_NETLIST)"
	@/usr/bin/time -f "gate: compile %e s, %M kB" $(GATE_LIMIT) $(IVERILOG) -g2012 \
		-s tb_gate_reset -o $(GATE_DIR)/reset.vvp dv/gate/tb_gate_reset.sv $(GATE_MACROS) \
		$(GATE_NETLIST) $(addprefix -l ,$(GATE_CELLS)) >$(GATE_DIR)/compile.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GATE_DIR)/compile.log | tail -n 30; exit 1; }
	@tail -n 1 $(GATE_DIR)/compile.log
	@set -o pipefail; /usr/bin/time -f "gate: run %e s, %M kB" timeout $(GATE_TIMEOUT) \
		$(GATE_LIMIT) $(VVP) -n $(GATE_DIR)/reset.vvp 2>&1 | tee $(GATE_DIR)/run.log \
		|| { echo "gate: simulation failed or timed out"; exit 1; }
	@grep -q "^gate: PASS" $(GATE_DIR)/run.log || { echo "gate: no pass line in $(GATE_DIR)/run.log"; \
		exit 1; }

# decode cases of the vector generator, from model seed GATE_SEED on: clean frames through the
# loopback at M = 16, noisy frames on the slot input at M = 16 (iterations, a failure at the limit
# and an overflow) and at M = 64, rate 2/3, and clean frames through the loopback at M = 32, rate
# 2/3. The build parameters are the default build's (NZ_MAX,
# LLR_W, SM_W, N_OUTER, WIN_LEN), which the testbench checks against PARAMS before it uses the
# model's results. One build of the testbench runs every case, because it reads the case at run
# time.
GATE_CASES ?= clean noisy m64 m32
GATE_SEED ?= 1000
GATE_BUILD_PARAMS := 4 7 8 8 32
GATE_DECODE_TIMEOUT ?= 3600
GATE_JOBS ?= 2
GATE_RUN_ARGS := +verilator+seed+7 +verilator+rand+reset+2

# runs the cases on one build: $(1) names the run, $(2) is the binary, $(3) the log prefix and
# $(4) any further arguments. The vectors are written again for every run, so a new GATE_SEED
# always takes effect, and a case that fails leaves the others to run before the target fails.
define gate_run
	@test -n "$(GATE_CASES)" || { echo "gate-decode: GATE_CASES is empty"; exit 1; }
	@failed=""; \
	for case in $(GATE_CASES); do \
		mkdir -p $(GATE_DIR)/decode/$$case; \
		$(GATE_DIR)/apz_gate_vectors $(GATE_DIR)/decode/$$case $$case $(GATE_SEED) \
			$(GATE_BUILD_PARAMS) || { failed="$$failed $$case"; continue; }; \
		/usr/bin/time -f "gate-decode: $(1) run of $$case %e s, %M kB" \
			timeout $(GATE_DECODE_TIMEOUT) $(2) +vectors=$(GATE_DIR)/decode/$$case \
			$(GATE_RUN_ARGS) $(4) 2>&1 | tee $(3).$$case.log; \
		if [ $${PIPESTATUS[0]} -ne 0 ]; then \
			echo "gate-decode: $(1) run of $$case failed or timed out"; failed="$$failed $$case"; \
		elif ! grep -q "^gate-decode: PASS" $(3).$$case.log; then \
			echo "gate-decode: no pass line in $(3).$$case.log"; failed="$$failed $$case"; \
		fi; \
	done; \
	test -z "$$failed" || { echo "gate-decode: $(1) failed:$$failed"; exit 1; }
endef

# the standard cells become yosys gates through their liberty functions at the corner synthesis
# used, and the macros stay instances for the testbench's models
GATE_LIBERTY := $(filter-out %FAKE.lib,$(wildcard \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*))
GATE_MACRO_PORTS := $(wildcard dv/gate/fake*.v)
GATE_FLAT := $(GATE_DIR)/netlist/apz_scppm_flat.v
gate_flatten = $(foreach lib,$(GATE_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
	read_verilog -lib $(GATE_MACRO_PORTS); read_verilog $(2); \
	hierarchy -check -top $(1); flatten; opt_clean -purge; stat; write_verilog -noattr $(3)

# the netlist's c++ is compiled without optimisation, because gcc spends most of the build there
GATE_VFLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	--x-initial unique --output-split 20000 --output-split-cfuncs 2000 --build-jobs $(GATE_JOBS) \
	--MAKEFLAGS OPT_FAST=-O0 --MAKEFLAGS OPT_SLOW=-O0 --MAKEFLAGS OPT_GLOBAL=-O0

$(GATE_DIR)/apz_gate_vectors: $(MODEL_SRCS) $(MODEL_HDRS) dv/gate/apz_gate_vectors.c
	mkdir -p $(GATE_DIR)
	$(CC) $(CFLAGS_MODEL) -I$(MODEL_INC) -o $@ $(MODEL_SRCS) dv/gate/apz_gate_vectors.c -lm

$(GATE_DIR)/rtl/Vtb_gate_decode: dv/gate/tb_gate_decode.sv $(shell cat rtl/apz_scppm.f 2>/dev/null) \
		$(ILEAVE_CHECK)
	@command -v $(VERILATOR) >/dev/null || { echo "gate-decode: $(VERILATOR) not found"; exit 1; }
	mkdir -p $(GATE_DIR)/rtl
	$(VERILATOR) $(VSIM_FLAGS) --build-jobs $(GATE_JOBS) --top-module tb_gate_decode \
		-Mdir $(GATE_DIR)/rtl -o Vtb_gate_decode -f rtl/apz_scppm.f \
		dv/gate/tb_gate_decode.sv $(ILEAVE_CHECK) >$(GATE_DIR)/rtl.build.log 2>&1 \
		|| { tail -n 30 $(GATE_DIR)/rtl.build.log; exit 1; }

# the rtl build has the suite's coverage, so its data files go to the gate folder rather than
# the working directory or the suite's data
GATE_RTL_COVERAGE = $(if $(filter 1,$(COVERAGE)), \
	+verilator+coverage+file+$(GATE_DIR)/rtl.$$case.coverage.dat)

gate-decode-rtl: $(GATE_DIR)/rtl/Vtb_gate_decode $(GATE_DIR)/apz_gate_vectors
	$(call gate_run,rtl,$<,$(GATE_DIR)/rtl,$(GATE_RTL_COVERAGE))

$(GATE_FLAT): $(GATE_NETLIST) $(GATE_MACRO_PORTS)
	@command -v $(YOSYS) >/dev/null || { echo "gate-decode: $(YOSYS) not found"; exit 1; }
	@test -n "$(GATE_LIBERTY)" || { echo "gate-decode: no ASAP7 liberty files"; exit 1; }
	mkdir -p $(GATE_DIR)/netlist
	/usr/bin/time -f "gate-decode: flatten %e s, %M kB" $(YOSYS) -q \
		-l $(GATE_DIR)/netlist/flatten.log -p "$(call gate_flatten,apz_scppm,$(GATE_NETLIST),$@)"

$(GATE_DIR)/netlist/Vtb_gate_decode: $(GATE_FLAT) dv/gate/tb_gate_decode.sv $(GATE_MACROS)
	@command -v $(VERILATOR) >/dev/null || { echo "gate-decode: $(VERILATOR) not found"; exit 1; }
	/usr/bin/time -f "gate-decode: netlist build %e s, %M kB" $(VERILATOR) $(GATE_VFLAGS) \
		--top-module tb_gate_decode -Mdir $(GATE_DIR)/netlist \
		-o Vtb_gate_decode dv/gate/tb_gate_decode.sv $(GATE_MACROS) $(GATE_FLAT) \
		>$(GATE_DIR)/netlist.build.log 2>&1 || { tail -n 30 $(GATE_DIR)/netlist.build.log; exit 1; }
	@tail -n 1 $(GATE_DIR)/netlist.build.log

gate-decode-netlist: gate-check $(GATE_DIR)/netlist/Vtb_gate_decode $(GATE_DIR)/apz_gate_vectors
	$(call gate_run,netlist,$(GATE_LIMIT) $(GATE_DIR)/netlist/Vtb_gate_decode,$(GATE_DIR)/netlist)

# the rtl run checks the testbench before the netlist is built
gate-decode: gate-check
	@$(MAKE) --no-print-directory gate-decode-rtl
	@$(MAKE) --no-print-directory gate-decode-netlist

# one unit's netlist in place of its rtl, for a unit synthesized alone with make synth UNIT=...
GATE_UNIT ?=
GATE_UNIT_DIR := $(GATE_DIR)/unit_$(GATE_UNIT)
GATE_UNIT_NETLIST ?= $(BUILD)/syn/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/1_2_yosys.v
GATE_UNIT_RTL = $(filter-out rtl/$(GATE_UNIT).sv,$(shell cat rtl/apz_scppm.f))

$(GATE_UNIT_DIR)/flat.v: $(GATE_UNIT_NETLIST) $(GATE_MACRO_PORTS)
	@test -n "$(GATE_LIBERTY)" || { echo "gate-decode: no ASAP7 liberty files"; exit 1; }
	mkdir -p $(GATE_UNIT_DIR)
	/usr/bin/time -f "gate-decode: flatten %e s, %M kB" $(YOSYS) -q -l $(GATE_UNIT_DIR)/flatten.log \
		-p "$(call gate_flatten,$(GATE_UNIT),$(GATE_UNIT_NETLIST),$@)"

$(GATE_UNIT_DIR)/Vtb_gate_decode: $(GATE_UNIT_DIR)/flat.v dv/gate/tb_gate_decode.sv $(GATE_MACROS)
	/usr/bin/time -f "gate-decode: $(GATE_UNIT) build %e s, %M kB" $(VERILATOR) $(GATE_VFLAGS) \
		--top-module tb_gate_decode -Mdir $(GATE_UNIT_DIR) \
		-o Vtb_gate_decode $(GATE_UNIT_RTL) dv/gate/tb_gate_decode.sv $(GATE_MACROS) $< \
		>$(GATE_UNIT_DIR).build.log 2>&1 || { tail -n 30 $(GATE_UNIT_DIR).build.log; exit 1; }
	@tail -n 1 $(GATE_UNIT_DIR).build.log

gate-decode-unit-check:
	$(if $(GATE_UNIT),,$(error gate-decode-unit: GATE_UNIT is not set))
	$(if $(wildcard rtl/$(GATE_UNIT).sv),,$(error gate-decode-unit: no rtl/$(GATE_UNIT).sv))
	$(if $(wildcard $(GATE_UNIT_NETLIST)),,$(error gate-decode-unit: no netlist \
		$(GATE_UNIT_NETLIST). Run make synth UNIT=$(GATE_UNIT) to make it))
	@for tool in $(YOSYS) $(VERILATOR); do \
		command -v $$tool >/dev/null || { echo "gate-decode-unit: $$tool not found"; exit 1; }; \
	done

gate-decode-unit: gate-decode-unit-check
	@$(MAKE) --no-print-directory $(GATE_UNIT_DIR)/Vtb_gate_decode $(GATE_DIR)/apz_gate_vectors
	$(call gate_run,$(GATE_UNIT),$(GATE_LIMIT) $(GATE_UNIT_DIR)/Vtb_gate_decode,$(GATE_UNIT_DIR))
