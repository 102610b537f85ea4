# symbiyosys proofs at small sizes: fifo order, buffer and slot ownership, dma ring, record order,
# record response, cancel and drain bounds

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS := fifo iterctl dma records live chbuf drain
FORMAL_COVER_JOBS := records_cover
FORMAL_TOOLS := sby yosys yosys-smtbmc bitwuzla

.PHONY: formal formal-cover

# a missing tool, an error or an undecided proof fails the target
FORMAL_RUN = @for tool in $(FORMAL_TOOLS); do \
		command -v $$tool >/dev/null || { echo "FORMAL FAIL: $$tool not found"; exit 1; }; \
	done; \
	mkdir -p $(FORMAL_DIR); status=0; start=$$(date +%s); \
	for job in $(1); do \
		job_start=$$(date +%s); \
		(cd dv/formal && sby -f --prefix $(abspath $(FORMAL_DIR))/$$job $$job.sby) >$(FORMAL_DIR)/$$job.log 2>&1 || status=1; \
		results=$$(grep -E 'DONE \(' $(FORMAL_DIR)/$$job.log | sed -E 's/.*\[[^]]*\/([^]/]*)\] DONE \(([A-Z]+).*/\1 \2/'); \
		if [[ -z $$results ]]; then echo "$$job: no result"; status=1; fi; \
		while read -r name result; do \
			[[ -z $$name ]] && continue; \
			echo "formal $$name: $$result ($$(( $$(date +%s) - job_start )) s)"; \
			[[ $$result == PASS ]] || status=1; \
		done <<<"$$results"; \
	done; \
	echo "formal time: $$(( $$(date +%s) - start )) s"; exit $$status

formal:
	$(call FORMAL_RUN,$(FORMAL_JOBS))

# reachability of both record kinds in the record proof, about ten minutes, outside CI
formal-cover:
	$(call FORMAL_RUN,$(FORMAL_COVER_JOBS))
