SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

# a plain make runs JOBS jobs at once and every sub-make, the verilator builds included, shares
# its job slots
ifeq ($(MAKELEVEL)$(filter -j%,$(MAKEFLAGS)),0)
MAKEFLAGS += -j$(JOBS) --output-sync=target
endif
ifneq ($(filter clean,$(MAKECMDGOALS)),)
.NOTPARALLEL:
endif

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
CC := gcc
CFLAGS_MODEL := -O2 -Wall -Wextra -Werror -std=c11

# layout of the rtl, checked by make lint and applied by make format
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2 --wrap_spaces=4
RTL_SOURCES = $(sort $(filter-out -% +%,$(shell cat rtl/*.f)))

# simulation builds: assertions always on, warnings shown but only lint fails on them; the c++ is
# split into one unit per generated file so that the builds spread over the job slots
VSIM_OPT ?= -O1
VSIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --output-groups 0 \
	--MAKEFLAGS OPT_FAST=$(VSIM_OPT) --MAKEFLAGS OPT_SLOW=-O0 --MAKEFLAGS OPT_GLOBAL=-O1

# every simulation build counts lines, branch arms and cover points of the design, so that the
# suite runs once for the tests and the coverage; COVERAGE=0 builds without
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VSIM_FLAGS += --coverage-line --coverage-user dv/cov/apz_cov.vlt
endif

# the mutant copies inherit the cache, and its paths are taken relative to the tree
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# unit tests register themselves here; KNOWN_FAIL lists tests that fail and are known issues
TESTS :=
SWEEP_TESTS :=
KNOWN_FAIL :=
LINT_TOPS :=
MUTANT_UNITS := dma encoder regs jobmgr ileave iterctl outer inner ingest pstat chstore

# result file of a test; a testbench shared by several tests is made once as their prerequisite
RESULT = $(addprefix $(BUILD)/logs/,$(addsuffix .result,$(1)))

# make -n, -q and -t still run a recipe line that names $(MAKE), with the option passed on to the
# sub-make, so a line that records results first checks DRY_RUN and then only runs the sub-make
DRY_RUN = $(strip $(foreach flag,n q t,$(findstring $(flag),$(firstword -$(MAKEFLAGS)))))

# the simulation-only interleaver checker, bound into apz_ileave by every testbench that holds it
ILEAVE_CHECK := dv/tb/ileave/apz_ileave_check.sv dv/tb/ileave/apz_ileave_bind.sv

# the model's fragment defines the sources the others link
include dv/mk/model.mk
include $(filter-out dv/mk/model.mk,$(sort $(wildcard dv/mk/*.mk)))

.PHONY: all lint format test sweep elab mutants coverage clean $(TESTS)

# each top-level testbench build takes the lock of its lane, the lanes taken in turn in the order
# of TOP_BUILD_ORDER. In make test each build also waits, as an order-only prerequisite, for the
# one before it in its lane, so that none holds a job slot while it waits on its lock; a build that
# fails there leaves the later builds of its lane, and their tests, unmade.
TOP_BUILD_LANES := $(shell for ((i = 0; i < $(words $(TOP_BUILD_ORDER)); i++)); do \
	echo $$((i % $(TOP_BUILDS))); done)
$(foreach pair,$(join $(addsuffix :,$(TOP_BUILD_ORDER)),$(TOP_BUILD_LANES)), \
	$(eval $(firstword $(subst :, ,$(pair))): private TOP_BUILD_LANE := $(lastword $(subst :, ,$(pair)))))
ifeq ($(TOP_BUILD_CHAIN),1)
$(foreach pair,$(join $(addsuffix :|,$(wordlist $(shell echo $$(($(TOP_BUILDS) + 1))),$(words \
	$(TOP_BUILD_ORDER)),$(TOP_BUILD_ORDER))),$(TOP_BUILD_ORDER)), \
	$(if $(findstring :|,$(pair)),$(eval $(subst :|,: | ,$(pair)))))
endif

all: lint test elab

# each test runs in a sub-make of its own with its log in build/logs, once the testbenches that
# its fragment names as prerequisites of its result are built; the longest top-level runs start
# first, longest first, so that the suite does not end on one of them, then the largest testbenches
LARGE = test-top-% test-core% test-inner% test-outer%
LONG = test-top-soft-reset test-top-params-high test-top-cancel-late-128 test-top-overflow-nz8 \
	test-top-ecc-128 test-top-lock-time-m128 test-top-params-low test-top-errors-128-stall \
	test-top-modes-slot-128 test-top-sync-loss test-top-lock-time-m64 test-top-slip-m128-early \
	test-top-axi-stall test-top-modes-loopback-128 test-top-errors-128-sync test-top-slip-m128-late
run_suite = mkdir -p $(BUILD)/logs && rm -f $(call RESULT,$(1)); \
	$(MAKE) --no-print-directory -k $(2) $(call RESULT,$(filter $(1),$(LONG)) \
		$(filter-out $(LONG),$(filter $(LARGE),$(1))) $(filter-out $(LARGE),$(1))) \
		>$(BUILD)/logs/$@-builds.log 2>&1; \
	BUILD=$(BUILD) scripts/run_tests.sh "$(1)" "$(KNOWN_FAIL)"

# each step reports its own time
TIMED = start=$$SECONDS; $(1); status=$$?; echo "$@: $$((SECONDS - start)) s"; exit $$status

$(BUILD)/logs/%.result:
	@if [[ -n "$(DRY_RUN)" ]]; then $(MAKE) --no-print-directory TOP_BUILD_CHAIN= $*; exit; fi; \
	mkdir -p $(@D); rm -f $(COV_DAT_DIR)/$*.dat $(COV_DAT_DIR)/$*.*.dat; start=$$SECONDS; \
	if $(MAKE) --no-print-directory TOP_BUILD_CHAIN= $* >$(BUILD)/logs/$*.log 2>&1; then result=PASS; \
		else result=FAIL; fi; echo "$$result $$((SECONDS - start))" >$@

test:
	@$(call TIMED,$(call run_suite,$(TESTS),TOP_BUILD_CHAIN=1))

# parameter values between the range ends, outside ci, and the front end's own sweep where its
# fragment has one
SWEEP_FRONTEND = $(shell $(MAKE) -q sweep-frontend >/dev/null 2>&1; test $$? -ne 2 && echo sweep-frontend)
sweep:
	@$(call TIMED,$(call run_suite,$(SWEEP_TESTS) $(SWEEP_FRONTEND)))

lint:
	@$(call TIMED,scripts/lint.sh "$(LINT_TOPS)" "$(RTL_SOURCES)" "$(VERIBLE_FORMAT) $(VERIBLE_FLAGS)")

# a file the formatter cannot parse stops the run, where the tool would otherwise leave it as it is
format:
	@for file in $(RTL_SOURCES); do $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --failsafe_success=false --inplace $$file || exit 1; done

elab:
	@$(call TIMED,scripts/elab.sh "$(LINT_TOPS)")

# next to the tests the mutants wait for them, whose builds fill the compiler cache; the copies run
# outside the job slots, so beside two top-level builds they could pass the machine's memory
ifneq ($(filter test,$(MAKECMDGOALS)),)
mutants: | test
endif
mutants:
	@$(call TIMED,JOBS=$(JOBS) scripts/mutants.py run "$(MUTANT_UNITS)")

clean:
	rm -rf $(BUILD)
