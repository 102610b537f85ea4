# Alpheratz-SCPPM build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 4

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
CC := gcc
CFLAGS_MODEL := -O2 -Wall -Wextra -Werror -std=c11

# simulation builds: assertions always on, warnings shown but only lint fails on them
VSIM_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2

# unit tests register themselves here; KNOWN_FAIL lists tests that fail and are known issues
TESTS :=
KNOWN_FAIL :=
LINT_TOPS :=
MUTANT_UNITS := dma encoder regs jobmgr ileave iterctl outer inner ingest pstat chstore

# the model's fragment defines the sources the others link
include dv/mk/model.mk
include $(filter-out dv/mk/model.mk,$(sort $(wildcard dv/mk/*.mk)))

.PHONY: all lint test elab mutants clean $(TESTS)

all: lint test elab

test:
	@scripts/run_tests.sh "$(TESTS)" "$(KNOWN_FAIL)"

lint:
	@scripts/lint.sh "$(LINT_TOPS)"

elab:
	@scripts/elab.sh "$(LINT_TOPS)"

mutants:
	@scripts/mutants.py run "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
