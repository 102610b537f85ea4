# a codeword dropped for want of a channel buffer just before an order change on the slot input

TESTS += test-top-drop-order
$(call RESULT,test-top-drop-order): $(TOP_DIR)/Vtb_top

.PHONY: test-top-drop-order
test-top-drop-order:
	$(TOP_BINARY)
	$(TOP_DIR)/Vtb_top +test=drop-order +seed=11 +verilator+seed+11 +verilator+rand+reset+2 \
		$(call COV_RUN,$@)
