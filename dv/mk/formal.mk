# symbiyosys proofs at small sizes: fifo order, buffer and slot ownership, dma ring, record order,
# record response, cancel and drain bounds, aperture combining against its rules

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS := fifo iterctl dma records chbuf drain combine
FORMAL_COVER_JOBS := records:cover
FORMAL_TOOLS := sby yosys yosys-smtbmc bitwuzla

.PHONY: formal formal-cover

# a job is a .sby file, run task by task over its default tasks, or file:task for one task
# a missing tool, an error or an undecided proof fails the target
FORMAL_RUN = @for tool in $(FORMAL_TOOLS); do \
		command -v $$tool >/dev/null || { echo "FORMAL FAIL: $$tool not found"; exit 1; }; \
	done; \
	mkdir -p $(FORMAL_DIR); status=0; start=$$(date +%s); \
	for job in $(1); do \
		file=$${job%%:*}; \
		if [[ $$job == *:* ]]; then tasks=$${job\#*:}; \
		else tasks=$$(cd dv/formal && sby --dumpdefaults $$file.sby) || { echo "$$file: no task list"; status=1; continue; }; fi; \
		for task in $${tasks:-.}; do \
			name=$$file; [[ $$task == . ]] || name=$${file}_$$task; \
			task_start=$$(date +%s); \
			(cd dv/formal && sby -f --prefix $(abspath $(FORMAL_DIR))/$$file $$file.sby $${task\#.}) >$(FORMAL_DIR)/$$name.log 2>&1 || status=1; \
			result=$$(grep -E '\] DONE \(' $(FORMAL_DIR)/$$name.log | sed -E 's/.*\] DONE \(([A-Z]+).*/\1/' | tail -n 1); \
			echo "formal $$name: $${result:-no result} ($$(( $$(date +%s) - task_start )) s)"; \
			[[ $$result == PASS ]] || status=1; \
		done; \
	done; \
	echo "formal time: $$(( $$(date +%s) - start )) s"; exit $$status

formal:
	$(call FORMAL_RUN,$(FORMAL_JOBS))

# reachability of both record kinds in the record proof, outside CI
formal-cover:
	$(call FORMAL_RUN,$(FORMAL_COVER_JOBS))
