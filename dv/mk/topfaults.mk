# error paths at the orders and rates that the other top-level tests leave out, loss of lock
# at M = 32 and 64, faults across an order change under a held write channel and while two
# orders decode side by side, all-erased codewords at the largest iteration limit and the ECC
# test at M = 32 and 64; a test that fails on the design stays in TESTS and is listed in
# KNOWN_FAIL as well

TOP_FAULTS_RUNS := faults-16-23 faults-32-12 faults-32-23 faults-64-12 faults-64-23 faults-128-12 \
	faults-128-23
TOP_FAULTS_ARGS_16 := +mode=0
TOP_FAULTS_ARGS_32 := +mode=1
TOP_FAULTS_ARGS_64 := +mode=2
TOP_FAULTS_ARGS_128 := +mode=3
TOP_FAULTS_ARGS_12 := +rate=0
TOP_FAULTS_ARGS_23 := +rate=1

TOP_FAULTS_OTHER := sync-loss-m32 sync-loss-m64 fault-mix fault-mix-16-128 erased-limit-128 ecc-32 \
	ecc-64 fault-change fault-change-64-32
TOP_FAULTS_OTHER_ARGS_sync-loss-m32 := +test=sync-hysteresis +mode=1 +rate=1
TOP_FAULTS_OTHER_ARGS_sync-loss-m64 := +test=sync-hysteresis +mode=2 +rate=0
TOP_FAULTS_OTHER_ARGS_fault-mix := +test=fault-mix
TOP_FAULTS_OTHER_ARGS_fault-mix-16-128 := +test=fault-mix +mode=0 +rate=0 +new_mode=3 +new_rate=1
TOP_FAULTS_OTHER_ARGS_erased-limit-128 := +test=erased-limit +mode=3 +rate=1
TOP_FAULTS_OTHER_ARGS_ecc-32 := +test=ecc +mode=1
TOP_FAULTS_OTHER_ARGS_ecc-64 := +test=ecc +mode=2
TOP_FAULTS_OTHER_ARGS_fault-change := +test=fault-change
TOP_FAULTS_OTHER_ARGS_fault-change-64-32 := +test=fault-change +mode=2 +rate=0 +new_mode=1 \
	+new_rate=1 +weak_ks=700 +old_limit=10

TOP_FAULTS_KNOWN_FAIL :=

TOP_FAULTS_ALL := $(TOP_FAULTS_RUNS) $(TOP_FAULTS_OTHER)
TESTS += $(addprefix test-top-,$(TOP_FAULTS_ALL))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_FAULTS_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_FAULTS_ALL))): $(TOP_DIR)/Vtb_top

.PHONY: $(addprefix test-top-,$(TOP_FAULTS_ALL))
$(addprefix test-top-,$(TOP_FAULTS_RUNS)): test-top-faults-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=faults $(TOP_FAULTS_ARGS_$(firstword $(subst -, ,$*))) \
		$(TOP_FAULTS_ARGS_$(lastword $(subst -, ,$*))) +seed=11 +verilator+seed+11 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)

$(addprefix test-top-,$(TOP_FAULTS_OTHER)): test-top-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top $(TOP_FAULTS_OTHER_ARGS_$*) +seed=11 +verilator+seed+11 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)
