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

$(ANALYSIS_DIR)/overflow_analysis: dv/checks/overflow_analysis.c $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(ANALYSIS_DIR)
	$(CC) $(ANALYSIS_CFLAGS) -I$(MODEL_INC) -o $@ dv/checks/overflow_analysis.c $(MODEL_SRCS) -lm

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

# a point is order:level_db:chunks, and chunk k of a point decodes frames k*FER_CHUNK onward
FER_CHUNK ?= 250
FER_POINTS ?= 16:-0.30:111 16:-0.40:15 64:0.00:150 64:-0.15:9
FER_DIR := $(ANALYSIS_DIR)/fer

fer_field = $(word $(1),$(subst :, ,$(2)))
fer_files = $(foreach p,$(FER_POINTS),$(foreach k,$(shell seq 0 $$(($(call fer_field,3,$(p)) - 1))),\
	$(FER_DIR)/m$(call fer_field,1,$(p))_$(call fer_field,2,$(p))_$(FER_CHUNK)_$(k).txt))

# stem is order_level_frames_index
$(FER_DIR)/m%.txt: $(ANALYSIS_DIR)/fer_compare
	mkdir -p $(FER_DIR)
	$(ANALYSIS_DIR)/fer_compare chunk $(subst _, ,$*) > $@.part
	mv $@.part $@

# chunks run in parallel under make -j
fer: $(ANALYSIS_DIR)/fer_compare $(fer_files)
	set -o pipefail; $(ANALYSIS_DIR)/fer_compare combine $(fer_files) | tee $(ANALYSIS_DIR)/fer_compare.log
