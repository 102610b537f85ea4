# second slips while sync verifies a new position, on the top-level testbench binary; a test that
# fails on the design stays in TESTS and is listed in KNOWN_FAIL as well

# a late slip of k beats in LOCK, which sync follows from FLYWHEEL into VERIFY, then j beats taken
# out of the provisional codeword, at every M: mM-kK-jJ, each with its LOSS_COUNT after the colon
TOP_VERIFY_SLIPS := m16-k40-j32:2 m16-k40-j40:3 m16-k20-j7:4 m32-k24-j24:4 m32-k33-j10:2 \
	m64-k16-j5:3 m64-k12-j12:2 m128-k40-j40:4 m128-k30-j1:3
TOP_VERIFY_SLIP_RUNS := $(addprefix verify-slip-,$(foreach r,$(TOP_VERIFY_SLIPS),$(firstword \
	$(subst :, ,$(r)))))

# j beats taken out of frame 0's codeword at the first acquisition: mM-jJ
TOP_ACQUIRE_SLIP_RUNS := $(addprefix acquire-slip-,m16-j3 m16-j36 m32-j20 m64-j40 m128-j9)

# a miss in VERIFY while two codewords decode, at M = 16 and rate 1/2 (rate 2/3 with -23), after a
# late slip of k beats, with frame 3's marker j beats past the check beat: kK-jJ
TOP_VERIFY_MISS_RUNS := $(addprefix verify-miss-,k2-j1 k6-j2 k10-j3 k14-j4 k18-j5 k22-j6 k26-j7 \
	k30-j8 23-k16-j5)

TOP_VERIFY_RUNS := $(TOP_VERIFY_SLIP_RUNS) $(TOP_ACQUIRE_SLIP_RUNS) $(TOP_VERIFY_MISS_RUNS)
TOP_VERIFY_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_VERIFY_RUNS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_VERIFY_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_VERIFY_RUNS))): $(TOP_DIR)/Vtb_top

TOP_VERIFY_FIELD = $(patsubst $(1)%,%,$(filter $(1)%,$(subst -, ,$(2))))
TOP_VERIFY_RUN = $(TOP_DIR)/Vtb_top $(1) +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
	$(call COV_RUN,$(2))

.PHONY: $(addprefix test-top-,$(TOP_VERIFY_RUNS))
$(addprefix test-top-,$(TOP_VERIFY_SLIP_RUNS)): test-top-verify-slip-%:
	$(TOP_BINARY)
	$(call TOP_VERIFY_RUN,+test=verify-slip +order=$(call TOP_VERIFY_FIELD,m,$*) \
		+slip=$(call TOP_VERIFY_FIELD,k,$*) +back=$(call TOP_VERIFY_FIELD,j,$*) \
		+loss=$(lastword $(subst :, ,$(filter $*:%,$(TOP_VERIFY_SLIPS)))),$@)

$(addprefix test-top-,$(TOP_ACQUIRE_SLIP_RUNS)): test-top-acquire-slip-%:
	$(TOP_BINARY)
	$(call TOP_VERIFY_RUN,+test=verify-slip +order=$(call TOP_VERIFY_FIELD,m,$*) +slip=0 \
		+back=$(call TOP_VERIFY_FIELD,j,$*),$@)

$(addprefix test-top-,$(TOP_VERIFY_MISS_RUNS)): test-top-verify-miss-%:
	$(TOP_BINARY)
	$(call TOP_VERIFY_RUN,+test=verify-miss-busy +rate=$(if $(filter 23-%,$*),1,0) \
		+slip=$(call TOP_VERIFY_FIELD,k,$*) +late=$(call TOP_VERIFY_FIELD,j,$*),$@)
