# front end: ingest, compressor and channel store together against the model's slot streams

FRONTEND_TESTS := test-frontend-pstat test-frontend-acq test-frontend-sync test-frontend-drop \
	test-frontend-ecc
TESTS += $(FRONTEND_TESTS)
LINT_TOPS += apz_ingest:rtl/apz_frontend.f apz_pstat:rtl/apz_frontend.f apz_chstore:rtl/apz_frontend.f

FRONTEND_DIR := $(BUILD)/frontend
FRONTEND_MODEL := $(MODEL_SRCS)
FRONTEND_TB := dv/tb/apz_model_pkg.sv dv/tb/frontend/tb_frontend.sv
FRONTEND_DEPS := rtl/apz_frontend.f $(shell cat rtl/apz_frontend.f) $(FRONTEND_TB) \
	dv/tb/frontend/tb_frontend_tests.svh $(FRONTEND_MODEL) $(wildcard dv/model/*.h)
FRONTEND_RUN := +verilator+seed+7 +verilator+rand+reset+2

# the default build and the ends of the NZ_MAX range
FRONTEND_DEFINES_nz4 :=
FRONTEND_DEFINES_nz2 := +define+APZ_NZ_MAX=2
FRONTEND_DEFINES_nz8 := +define+APZ_NZ_MAX=8

$(FRONTEND_DIR)/%/Vtb_frontend: $(FRONTEND_DEPS)
	rm -rf $(FRONTEND_DIR)/$* && mkdir -p $(FRONTEND_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(FRONTEND_DEFINES_$*) --top-module tb_frontend \
		-Mdir $(FRONTEND_DIR)/$* -o Vtb_frontend -Idv/tb/frontend -f rtl/apz_frontend.f \
		$(FRONTEND_TB) $(abspath $(FRONTEND_MODEL)) -CFLAGS "-I$(abspath dv/model)" \
		>$(FRONTEND_DIR)/$*.build.log 2>&1 || (tail -n 30 $(FRONTEND_DIR)/$*.build.log; false)

$(call RESULT,$(FRONTEND_TESTS)): $(foreach v,nz4 nz2 nz8,$(FRONTEND_DIR)/$(v)/Vtb_frontend)

# the tests share their builds, made under a lock because the test runner starts them in parallel
FRONTEND_BUILD = mkdir -p $(FRONTEND_DIR) && flock $(FRONTEND_DIR).lock $(MAKE) --no-print-directory

.PHONY: $(FRONTEND_TESTS) test-frontend-acq-every

test-frontend-pstat:
	@$(FRONTEND_BUILD) $(foreach v,nz4 nz2 nz8,$(FRONTEND_DIR)/$(v)/Vtb_frontend)
	@status=0; for v in nz4 nz2 nz8; do \
		echo "front end build $$v"; \
		$(FRONTEND_DIR)/$$v/Vtb_frontend +test=pstat +seed=3 $(FRONTEND_RUN) || status=1; \
	done; exit $$status

test-frontend-acq:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=acq +seed=5 $(FRONTEND_RUN)

test-frontend-sync:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=sync +seed=11 $(FRONTEND_RUN)

test-frontend-drop:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=drop +seed=13 $(FRONTEND_RUN)

test-frontend-ecc:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=ecc +seed=17 $(FRONTEND_RUN)

# every start offset of an M = 16 frame, about 3,800 acquisitions; run by hand, too long for the suite
test-frontend-acq-every:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=acq +every_offset +seed=5 $(FRONTEND_RUN)
