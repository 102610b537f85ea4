# exhaustive interleaver check, written from the specification

TESTS += test-ilv-check

CHECKS_DIR := $(BUILD)/checks

$(CHECKS_DIR)/ilv_check: dv/checks/ilv_check.c
	mkdir -p $(CHECKS_DIR)
	$(CC) $(CFLAGS_MODEL) -o $@ $<

test-ilv-check: $(CHECKS_DIR)/ilv_check
	$(CHECKS_DIR)/ilv_check
