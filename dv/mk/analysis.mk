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

.PHONY: test-smw-check analysis fer fer-ap

test-smw-check: $(ANALYSIS_DIR)/smw_check
	$(ANALYSIS_DIR)/smw_check

analysis: $(ANALYSIS_DIR)/sync_analysis $(ANALYSIS_DIR)/overflow_analysis
	@set -o pipefail; status=0; \
	$(ANALYSIS_DIR)/sync_analysis | tee $(ANALYSIS_DIR)/sync_analysis.log || status=1; \
	$(ANALYSIS_DIR)/overflow_analysis | tee $(ANALYSIS_DIR)/overflow_analysis.log || status=1; \
	exit $$status

# a point is [mode:]order:level_db:chunks, the mode release when it is left out, and chunk k of
# a point decodes frames k*FER_CHUNK onward; fer-ap compares aperture 0 alone with four apertures
FER_CHUNK ?= 250
FER_POINTS ?= 16:-0.30:111 16:-0.40:15 64:0.00:150 64:-0.15:9
FER_AP_POINTS ?= alone:16:-0.45:16 alone:16:-0.35:80 four:16:-4.85:16 four:16:-4.75:80 \
	alone-dead:16:2.40:16 alone-dead:16:2.50:80 four-dead:16:-4.15:16 \
	four-dead:16:-4.05:80 alone:64:-0.30:16 alone:64:-0.20:80 four:64:-4.75:16 \
	four:64:-4.65:80 alone-dead:64:-0.15:16 alone-dead:64:-0.05:80 four-dead:64:-4.60:16 \
	four-dead:64:-4.50:80
FER_DIR := $(ANALYSIS_DIR)/fer

fer_point = $(if $(word 4,$(subst :, ,$(1))),$(subst :, ,$(1)),release $(subst :, ,$(1)))
fer_chunks = $(foreach p,$(1),$(foreach k,$(shell seq 0 $$(($(word 4,$(call fer_point,$(p))) - 1))),\
	$(FER_DIR)/$(subst $(eval) ,_,$(wordlist 1,3,$(call fer_point,$(p))))_$(FER_CHUNK)_$(k).txt))

# stem is mode_order_level_frames_index
$(FER_DIR)/%.txt: $(ANALYSIS_DIR)/fer_compare
	mkdir -p $(FER_DIR)
	$(ANALYSIS_DIR)/fer_compare chunk $(subst _, ,$*) > $@.part
	mv $@.part $@

# chunks run in parallel under make -j
fer: $(ANALYSIS_DIR)/fer_compare $(call fer_chunks,$(FER_POINTS))
	set -o pipefail; $(ANALYSIS_DIR)/fer_compare combine $(call fer_chunks,$(FER_POINTS)) | \
		tee $(ANALYSIS_DIR)/fer_compare.log

fer-ap: $(ANALYSIS_DIR)/fer_compare $(call fer_chunks,$(FER_AP_POINTS))
	set -o pipefail; $(ANALYSIS_DIR)/fer_compare combine $(call fer_chunks,$(FER_AP_POINTS)) | \
		tee $(ANALYSIS_DIR)/fer_apertures.log
