# registers and job manager: register map, interrupts, counters, job queue, soft-reset sequence;
# the testbench is built with four apertures and with one

TESTS += test-regs test-regs-queue test-regs-n1
LINT_TOPS += apz_regs:rtl/apz_ctrl.f apz_jobmgr:rtl/apz_ctrl.f

REGS_DIR := $(BUILD)/regs
REGS_TB := dv/tb/regs/tb_regs.sv dv/tb/regs/tb_regs_queue.svh dv/tb/regs/tb_regs_ap.svh

$(REGS_DIR)/Vtb_regs: rtl/apz_ctrl.f $(shell cat rtl/apz_ctrl.f) $(REGS_TB)
	mkdir -p $(REGS_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_regs -Mdir $(REGS_DIR) -o Vtb_regs -Idv/tb/regs \
		-f rtl/apz_ctrl.f dv/tb/regs/tb_regs.sv >$(REGS_DIR).build.log 2>&1 \
		|| (tail -n 30 $(REGS_DIR).build.log; false)

# Made after the four-aperture build and without the compiler cache. Side by side and through the
# cache, the one-aperture build twice lost its slow precompiled header, which the two builds
# generate alike.
$(REGS_DIR)/n1/Vtb_regs: rtl/apz_ctrl.f $(shell cat rtl/apz_ctrl.f) $(REGS_TB) | $(REGS_DIR)/Vtb_regs
	mkdir -p $(REGS_DIR)/n1
	OBJCACHE= $(VERILATOR) $(VSIM_FLAGS) --top-module tb_regs -GN_APERTURE=1 -Mdir $(REGS_DIR)/n1 \
		-o Vtb_regs -Idv/tb/regs -f rtl/apz_ctrl.f dv/tb/regs/tb_regs.sv \
		>$(REGS_DIR)/n1.build.log 2>&1 || (tail -n 30 $(REGS_DIR)/n1.build.log; false)

$(call RESULT,test-regs test-regs-queue): $(REGS_DIR)/Vtb_regs
$(call RESULT,test-regs-n1): $(REGS_DIR)/n1/Vtb_regs

$(REGS_DIR)/regs_header_test: sw/apz_regs.h dv/tb/regs/regs_header_test.c
	mkdir -p $(REGS_DIR)
	$(CC) -O2 -Wall -Wextra -Werror -std=c11 -Isw -o $@ dv/tb/regs/regs_header_test.c
	g++ -O2 -Wall -Wextra -Werror -std=c++11 -fsyntax-only -x c++ sw/apz_regs.h

test-regs: $(REGS_DIR)/Vtb_regs $(REGS_DIR)/regs_header_test
	$(REGS_DIR)/regs_header_test
	$(REGS_DIR)/Vtb_regs +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@)

# job ends that meet a push
.PHONY: test-regs-queue
test-regs-queue: $(REGS_DIR)/Vtb_regs
	$(REGS_DIR)/Vtb_regs +queue +verilator+seed+1 +verilator+rand+reset+2 $(call COV_RUN,$@)

# the whole register test with one aperture, whose other aperture registers read 0
.PHONY: test-regs-n1
test-regs-n1: $(REGS_DIR)/n1/Vtb_regs
	$(REGS_DIR)/n1/Vtb_regs +verilator+seed+3 +verilator+rand+reset+2 $(call COV_RUN,$@)
