# a codeword dropped for want of a channel buffer just before an order change on the slot input

TESTS += test-top-drop-order
$(call RESULT,test-top-drop-order): $(TOP_DIR)/Vtb_top
$(eval $(call TOP_PLAIN_RULE,drop-order))
