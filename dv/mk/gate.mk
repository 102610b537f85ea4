# gate-level reset check of the synthesized netlist in Icarus, outside CI; GATE_NETLIST picks
# another netlist, and GATE_MEMORY caps each Icarus process in bytes

GATE_NETLIST ?= $(BUILD)/syn/apz_scppm/results/asap7/apz_scppm/base/1_2_yosys.v
GATE_DIR := $(BUILD)/gate
GATE_MEMORY ?= 6442450944
GATE_TIMEOUT ?= 3600
IVERILOG ?= iverilog
VVP ?= vvp

GATE_CELLS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
	SIMPLE_RVT_TT_201020.v AO_RVT_TT_201020.v OA_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	SEQ_RVT_TT_220101.v)
GATE_MACROS := $(wildcard dv/gate/apz_gate_*.v dv/gate/fake*.v)
GATE_LIMIT := prlimit --as=$(GATE_MEMORY)

.PHONY: gate

# icarus prints "sorry" for cell timing paths it does not model; the netlist is simulated
# with zero delay, so these lines are dropped from the shown log
gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; \
		exit 1; }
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
