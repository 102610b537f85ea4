# symbiyosys proofs at small sizes: fifo order, buffer and slot ownership, dma ring, record order,
# record response, cancel and drain bounds, aperture combining against its rules

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS := records combine chbuf drain dma iterctl fifo
FORMAL_COVER_JOBS := records:cover
FORMAL_TOOLS := sby yosys yosys-smtbmc bitwuzla

.PHONY: formal formal-cover

# a job is a .sby file, run task by task over its default tasks, or file:task for one task; a
# missing tool, an error or an undecided proof fails the target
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

# make formal runs each task as a job of its own, the longest proofs first, so that the tasks
# share the job slots. The task lists are read only when formal is a goal; a file whose list
# cannot be read gets the task "?", which fails.
ifneq ($(filter formal,$(MAKECMDGOALS)),)
FORMAL_TASKS := $(foreach job,$(FORMAL_JOBS),$(if $(findstring :,$(job)),$(job),$(addprefix $(job):, \
	$(or $(shell cd dv/formal && { sby --dumpdefaults $(job).sby || echo "?"; } 2>/dev/null),.))))
endif
FORMAL_NAME = $(subst :,_,$(patsubst %:.,%,$(1)))
FORMAL_RESULTS := $(foreach t,$(FORMAL_TASKS),$(FORMAL_DIR)/$(call FORMAL_NAME,$(t)).result)

# A task records its result and succeeds, so that one failed proof stops no other job. Each task
# has a folder prefix of its own, because sby keeps one status database under a prefix, and two
# tasks of one file writing it at once have left it malformed.
define FORMAL_TASK_RULE
$(FORMAL_DIR)/$(call FORMAL_NAME,$(1)).result:
	@mkdir -p $(FORMAL_DIR); rm -f $$@; start=$$$$(date +%s); result=; \
	for tool in $(FORMAL_TOOLS); do command -v $$$$tool >/dev/null || result="$$$$tool not found"; done; \
	if [[ "$(lastword $(subst :, ,$(1)))" == "?" ]]; then result="no task list"; fi; \
	if [[ -z $$$$result ]]; then \
		(cd dv/formal && sby -f --prefix $(abspath $(FORMAL_DIR))/$(call FORMAL_NAME,$(1)) \
			$(firstword $(subst :, ,$(1))).sby $(filter-out . ?,$(lastword $(subst :, ,$(1))))) \
			>$(FORMAL_DIR)/$(call FORMAL_NAME,$(1)).log 2>&1; \
		result=$$$$(grep -E '\] DONE \(' $(FORMAL_DIR)/$(call FORMAL_NAME,$(1)).log | \
			sed -E 's/.*\] DONE \(([A-Z]+).*/\1/' | tail -n 1); \
	fi; \
	echo "formal $(call FORMAL_NAME,$(1)): $$$${result:-no result} ($$$$(( $$$$(date +%s) - start )) s)"; \
	echo "$$$${result:-none}" >$$@
endef
$(foreach t,$(FORMAL_TASKS),$(eval $(call FORMAL_TASK_RULE,$(t))))
.PHONY: $(FORMAL_RESULTS)

formal: $(FORMAL_RESULTS)
	@passed=$$(cat $(FORMAL_RESULTS) /dev/null 2>/dev/null | grep -c -x PASS); \
	echo "formal: $(words $(FORMAL_RESULTS)) tasks, $$passed passed"; \
	[[ $(words $(FORMAL_RESULTS)) -gt 0 && $$passed -eq $(words $(FORMAL_RESULTS)) ]]

# reachability of both record kinds in the record proof, outside CI
formal-cover:
	$(call FORMAL_RUN,$(FORMAL_COVER_JOBS))
