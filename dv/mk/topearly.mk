# early slips in LOCK of the marker length or more, on the top-level testbench binary; a test that
# fails on the design stays in TESTS and is listed in KNOWN_FAIL as well

# e beats taken out of frame 2's codeword in LOCK, so that frame 3's marker comes e beats early
# while that codeword fills: mM-eE, each with its LOSS_COUNT after the colon
TOP_EARLY_SLIPS := m16-e32:1 m16-e33:2 m16-e200:3 m16-e1906:4 m32-e64:4 m32-e65:1 m32-e3056:2 \
	m64-e128:3 m64-e5104:1 m128-e256:2 m128-e8768:3

# the same with a false copy of the marker in frame 2's codeword ahead of frame 3's marker, or in
# frame 3's codeword behind it, so that LOCK keeps two hits before the miss
TOP_EARLY_COPIES := ahead-m16-e200:2 behind-m32-e1000:3

# two copies in a codeword in LOCK with the expected marker present, and the next marker erased:
# mM, each with its LOSS_COUNT
TOP_EARLY_FALSE := m16:2 m64:3

TOP_EARLY_NAMES = $(foreach r,$(1),$(firstword $(subst :, ,$(r))))
TOP_EARLY_RUNS := $(addprefix early-slip-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_SLIPS))) \
	$(addprefix early-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_COPIES))) \
	$(addprefix early-false-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_FALSE)))
TOP_EARLY_KNOWN_FAIL :=

TESTS += $(addprefix test-top-,$(TOP_EARLY_RUNS))
KNOWN_FAIL += $(addprefix test-top-,$(TOP_EARLY_KNOWN_FAIL))
$(call RESULT,$(addprefix test-top-,$(TOP_EARLY_RUNS))): $(TOP_DIR)/Vtb_top

TOP_EARLY_FIELD = $(patsubst $(1)%,%,$(filter $(1)%,$(subst -, ,$(2))))
TOP_EARLY_LOSS = $(lastword $(subst :, ,$(filter $(1):%,$(2))))
TOP_EARLY_COPY_ahead := 1
TOP_EARLY_COPY_behind := 2
TOP_EARLY_RUN = $(TOP_DIR)/Vtb_top $(1) +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
	$(call COV_RUN,$(2))

.PHONY: $(addprefix test-top-,$(TOP_EARLY_RUNS))
$(addprefix test-top-early-slip-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_SLIPS))): test-top-early-slip-%:
	$(TOP_BINARY)
	$(call TOP_EARLY_RUN,+test=early-slip +order=$(call TOP_EARLY_FIELD,m,$*) \
		+early=$(call TOP_EARLY_FIELD,e,$*) +loss=$(call TOP_EARLY_LOSS,$*,$(TOP_EARLY_SLIPS)),$@)

$(addprefix test-top-early-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_COPIES))): test-top-early-%:
	$(TOP_BINARY)
	$(call TOP_EARLY_RUN,+test=early-slip +copy=$(TOP_EARLY_COPY_$(firstword $(subst -, ,$*))) \
		+order=$(call TOP_EARLY_FIELD,m,$*) +early=$(call TOP_EARLY_FIELD,e,$*) \
		+loss=$(call TOP_EARLY_LOSS,$*,$(TOP_EARLY_COPIES)),$@)

$(addprefix test-top-early-false-,$(call TOP_EARLY_NAMES,$(TOP_EARLY_FALSE))): test-top-early-false-%:
	$(TOP_BINARY)
	$(call TOP_EARLY_RUN,+test=early-false +order=$(call TOP_EARLY_FIELD,m,$*) \
		+loss=$(call TOP_EARLY_LOSS,$*,$(TOP_EARLY_FALSE)),$@)
