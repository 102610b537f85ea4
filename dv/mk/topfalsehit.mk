# false hits at ACQ_THR while sync verifies, on the top-level testbench binary; a test that fails
# on the design stays in TESTS and is listed in KNOWN_FAIL as well

# kind-mM, with -weak for a marker at the old check beat at exactly LOCK_THR:
#   true      one copy in the provisional codeword, the old check beat on a true marker
#   pending   a second copy while the old check beat is pending
#   false     VERIFY entered and moved by copies, both checks missing
#   flywheel  a copy in the provisional codeword of a VERIFY entered from FLYWHEEL
#   busy      as flywheel, with two codewords decoding for the whole input
TOP_FALSEHIT_RUNS := true-m16 true-m64 true-m16-weak pending-m16 pending-m32 false-m16 \
	false-m128 flywheel-m16 flywheel-m64-weak busy-m16 busy-m32
TOP_FALSEHIT_KNOWN_FAIL :=

TOP_FALSEHIT_TESTS := $(addprefix test-top-falsehit-,$(TOP_FALSEHIT_RUNS))
TESTS += $(TOP_FALSEHIT_TESTS)
KNOWN_FAIL += $(addprefix test-top-falsehit-,$(TOP_FALSEHIT_KNOWN_FAIL))
$(call RESULT,$(TOP_FALSEHIT_TESTS)): $(TOP_DIR)/Vtb_top

TOP_FALSEHIT_TASK_true := falsehit-verify +copies=1
TOP_FALSEHIT_TASK_pending := falsehit-verify +copies=2
TOP_FALSEHIT_TASK_false := falsehit-false
TOP_FALSEHIT_TASK_flywheel := falsehit-flywheel
TOP_FALSEHIT_TASK_busy := falsehit-flywheel +busy
TOP_FALSEHIT_WORDS = $(subst -, ,$(1))

.PHONY: $(TOP_FALSEHIT_TESTS)
$(TOP_FALSEHIT_TESTS): test-top-falsehit-%:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=$(TOP_FALSEHIT_TASK_$(firstword $(call TOP_FALSEHIT_WORDS,$*))) \
		+order=$(patsubst m%,%,$(word 2,$(call TOP_FALSEHIT_WORDS,$*))) \
		$(if $(filter weak,$(call TOP_FALSEHIT_WORDS,$*)),+weak) +seed=11 +verilator+seed+11 \
		+verilator+rand+reset+2 $(call COV_RUN,$@)
