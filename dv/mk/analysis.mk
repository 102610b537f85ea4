# state-metric width check (ci), and the sync, overflow and frame-error analyses (outside ci)

TESTS += test-smw-check

ANALYSIS_DIR := $(BUILD)/analysis
ANALYSIS_CFLAGS := -O2 -Wall -Wextra -Werror -std=c11

$(ANALYSIS_DIR)/smw_check: dv/checks/smw_check.c $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(ANALYSIS_DIR)
	$(CC) $(ANALYSIS_CFLAGS) -I$(MODEL_INC) -o $@ dv/checks/smw_check.c $(MODEL_SRCS) -lm

$(ANALYSIS_DIR)/sync_analysis: dv/checks/sync_analysis.c $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(ANALYSIS_DIR)
	$(CC) $(ANALYSIS_CFLAGS) -I$(MODEL_INC) -o $@ dv/checks/sync_analysis.c $(MODEL_SRCS) -lm

$(ANALYSIS_DIR)/overflow_analysis: dv/checks/overflow_analysis.c
	mkdir -p $(ANALYSIS_DIR)
	$(CC) $(ANALYSIS_CFLAGS) -o $@ dv/checks/overflow_analysis.c -lm

$(ANALYSIS_DIR)/fer_compare: dv/checks/fer_compare.c $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(ANALYSIS_DIR)
	$(CC) $(ANALYSIS_CFLAGS) -I$(MODEL_INC) -o $@ dv/checks/fer_compare.c $(MODEL_SRCS) -lm

.PHONY: test-smw-check analysis fer

test-smw-check: $(ANALYSIS_DIR)/smw_check
	$(ANALYSIS_DIR)/smw_check

analysis: $(ANALYSIS_DIR)/sync_analysis $(ANALYSIS_DIR)/overflow_analysis
	@set -o pipefail; status=0; \
	$(ANALYSIS_DIR)/sync_analysis | tee $(ANALYSIS_DIR)/sync_analysis.log || status=1; \
	$(ANALYSIS_DIR)/overflow_analysis | tee $(ANALYSIS_DIR)/overflow_analysis.log || status=1; \
	exit $$status

# FER_FRAMES scales the frame counts and FER_ORDER (16 or 64) runs one order alone
FER_FRAMES ?= 1
FER_ORDER ?=
fer: $(ANALYSIS_DIR)/fer_compare
	set -o pipefail; $(ANALYSIS_DIR)/fer_compare $(FER_FRAMES) $(FER_ORDER) | tee $(ANALYSIS_DIR)/fer_compare.log
