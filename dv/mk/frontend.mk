# front end: ingest, compressor and channel store together against the model's slot streams

FRONTEND_TESTS := test-frontend-pstat test-frontend-acq test-frontend-sync test-frontend-drop \
	test-frontend-ecc test-frontend-slip test-frontend-order test-frontend-order-gap \
	test-frontend-input test-frontend-thr test-frontend-provisional test-frontend-aperture \
	test-frontend-restart test-frontend-verify-move test-frontend-discard-room test-frontend-early-slip
TESTS += $(FRONTEND_TESTS)
LINT_TOPS += apz_ingest:rtl/apz_frontend.f apz_pstat:rtl/apz_frontend.f apz_chstore:rtl/apz_frontend.f
LINT_TOPS += apz_combine:rtl/apz_combine.f

FRONTEND_DIR := $(BUILD)/frontend
FRONTEND_MODEL := $(MODEL_SRCS)
FRONTEND_TB := dv/tb/apz_model_pkg.sv dv/tb/frontend/tb_frontend.sv
FRONTEND_DEPS := rtl/apz_frontend.f $(shell cat rtl/apz_frontend.f) $(FRONTEND_TB) \
	dv/tb/frontend/tb_frontend_tests.svh dv/tb/frontend/tb_frontend_edges.svh \
	dv/tb/frontend/tb_frontend_aperture.svh dv/tb/frontend/tb_frontend_early.svh $(FRONTEND_MODEL) \
	$(wildcard dv/model/*.h)
FRONTEND_RUN := +verilator+seed+7 +verilator+rand+reset+2

# every NZ_MAX of the tested range; the suite runs the default and the ends
FRONTEND_NZ_SUITE := nz4 nz2 nz8
FRONTEND_NZ_SWEEP := nz2 nz3 nz4 nz5 nz6 nz7 nz8
FRONTEND_DEFINES_nz4 :=
$(foreach n,2 3 5 6 7 8,$(eval FRONTEND_DEFINES_nz$(n) := +define+APZ_NZ_MAX=$(n)))

$(FRONTEND_DIR)/%/Vtb_frontend: $(FRONTEND_DEPS)
	rm -rf $(FRONTEND_DIR)/$* && mkdir -p $(FRONTEND_DIR)/$*
	$(VERILATOR) $(VSIM_FLAGS) $(FRONTEND_DEFINES_$*) --top-module tb_frontend \
		-Mdir $(FRONTEND_DIR)/$* -o Vtb_frontend -Idv/tb/frontend -f rtl/apz_frontend.f \
		$(FRONTEND_TB) $(abspath $(FRONTEND_MODEL)) -CFLAGS "-I$(abspath dv/model)" \
		>$(FRONTEND_DIR)/$*.build.log 2>&1 || (tail -n 30 $(FRONTEND_DIR)/$*.build.log; false)

$(call RESULT,$(FRONTEND_TESTS)): $(foreach v,nz4 nz2 nz8,$(FRONTEND_DIR)/$(v)/Vtb_frontend)

# the tests share their builds, made under a lock because the test runner starts them in parallel
FRONTEND_BUILD = mkdir -p $(FRONTEND_DIR) && flock $(FRONTEND_DIR).lock $(MAKE) --no-print-directory

.PHONY: $(FRONTEND_TESTS) test-frontend-acq-every sweep-frontend

# compressor against the model at the given builds
FRONTEND_PSTAT = @status=0; for v in $(1); do \
		echo "front end build $$v"; \
		$(FRONTEND_DIR)/$$v/Vtb_frontend +test=pstat +seed=3 $(FRONTEND_RUN) $(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status

test-frontend-pstat:
	@$(FRONTEND_BUILD) $(foreach v,$(FRONTEND_NZ_SUITE),$(FRONTEND_DIR)/$(v)/Vtb_frontend)
	$(call FRONTEND_PSTAT,$(FRONTEND_NZ_SUITE))

# four apertures of their own scales at every order, and the marker through one aperture alone
test-frontend-aperture:
	@$(FRONTEND_BUILD) $(foreach v,$(FRONTEND_NZ_SUITE),$(FRONTEND_DIR)/$(v)/Vtb_frontend)
	@status=0; for v in $(FRONTEND_NZ_SUITE); do \
		echo "front end build $$v"; \
		$(FRONTEND_DIR)/$$v/Vtb_frontend +test=aperture +seed=41 $(FRONTEND_RUN) \
			$(call COV_RUN,$@.$$v) || status=1; \
	done; exit $$status

# restart of the combined stream, the marker beat and the absent apertures of a codeword
test-frontend-restart:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=restart +seed=43 $(FRONTEND_RUN) $(call COV_RUN,$@)

# the whole NZ_MAX range, outside the suite
sweep-frontend:
	@$(FRONTEND_BUILD) $(foreach v,$(FRONTEND_NZ_SWEEP),$(FRONTEND_DIR)/$(v)/Vtb_frontend)
	$(call FRONTEND_PSTAT,$(FRONTEND_NZ_SWEEP))

test-frontend-acq:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=acq +seed=5 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-sync:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=sync +seed=11 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-drop:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=drop +seed=13 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-ecc:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=ecc +seed=17 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-slip:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=slip +seed=19 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-order:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=order +seed=23 $(FRONTEND_RUN) $(call COV_RUN,$@)

# an order change that finishes while the input is idle, which the order test does not reach
test-frontend-order-gap:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=order-gap +seed=37 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-input:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=input +seed=29 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-thr:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=thr +seed=31 $(FRONTEND_RUN) $(call COV_RUN,$@)

# every start offset of an M = 16 frame, about 3,800 acquisitions; run by hand, too long for the suite
test-frontend-acq-every:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=acq +every_offset +seed=5 $(FRONTEND_RUN) $(call COV_RUN,$@)

test-frontend-provisional:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=provisional +seed=13 $(FRONTEND_RUN) $(call COV_RUN,$@)

# acquisition-level copies of the marker while the first codeword waits for VERIFY
test-frontend-verify-move:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=verify-move +seed=47 $(FRONTEND_RUN) $(call COV_RUN,$@)

# a discard while three accepted codewords wait, with the next first beat inside the compressor's
# latency
test-frontend-discard-room:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=discard-room +seed=53 $(FRONTEND_RUN) $(call COV_RUN,$@)

# early slips of a marker length or more in LOCK, and copies of the marker inside a locked codeword
test-frontend-early-slip:
	@$(FRONTEND_BUILD) $(FRONTEND_DIR)/nz4/Vtb_frontend
	$(FRONTEND_DIR)/nz4/Vtb_frontend +test=early-slip +seed=53 $(FRONTEND_RUN) $(call COV_RUN,$@)
