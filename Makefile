# Insch-MMU build targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

PYTHON ?= python3
JOBS ?= 2
TOP := ism_top
BUILDS := large small
BUILD_DIR := build
LINT_WAIVERS := lint/waivers.vlt

export SIM_JOBS := $(JOBS)

# Pattern targets such as lint-large stay off .PHONY, which would skip their rules
.PHONY: help lint lint-waivers test coverage elab synth model formal mutants clean

help:
	@echo "Targets: lint test coverage elab synth model formal mutants clean"
	@echo "Outside CI: pnr equivalence netlist-reset netlist-test (PNR_UNIT=unit PNR_BUILD=small|large), pnr-assembled"

# Lint with Verilator and slang, each build on its own
lint: lint-waivers $(BUILDS:%=lint-%)
	@echo "lint: passed on $(BUILDS)"

# Check that every waiver has a reason: a trailing comment in the waiver file, and a comment
# line just above or below each lint_off in the RTL
lint-waivers:
	@echo "lint: checking waiver reasons in $(LINT_WAIVERS) and rtl/"
	@! grep -n -E '^[[:space:]]*lint_off' $(LINT_WAIVERS) | grep -v -E '//[[:space:]]*[[:alpha:]]'
	@awk 'FNR == 1 { prev = "" } \
		pending { if ($$0 !~ /^[[:space:]]*\/\//) { print pending; bad = 1 } pending = "" } \
		/lint_off/ && prev !~ /^[[:space:]]*\/\// && $$0 !~ /\*\/[[:space:]]*\/\/./ { \
			pending = FILENAME ":" FNR ": lint_off without a reason" } \
		{ prev = $$0 } \
		END { exit bad }' rtl/*.sv

# Run both linters before failing, so one run shows every finding
lint-%: rtl/ism_%.f lint-waivers
	@mkdir -p $(BUILD_DIR)/lint
	@status=0; \
	echo "lint: verilator -Wall on the $* build"; \
	verilator --lint-only -Wall -Mdir $(BUILD_DIR)/lint/obj_$* --top-module $(TOP) $(LINT_WAIVERS) -f $< \
		2>&1 | tee $(BUILD_DIR)/lint/verilator_$*.log || status=1; \
	echo "lint: slang on the $* build"; \
	slang --top $(TOP) -Werror --error-limit 100 -f $< 2>&1 | tee $(BUILD_DIR)/lint/slang_$*.log || status=1; \
	exit $$status

# Unit and top-level tests on fixed seeds. Where pytest-xdist is installed, each worker takes one test at
# a time, and workers that need the same image wait for one build of it.
PARALLEL := $(shell $(PYTHON) -c 'import xdist' 2>/dev/null && printf -- '-n %s --dist load --maxschedchunk 1' $(JOBS))

# Coverage data of the last make test COVERAGE=1, kept apart for each checkout that shares the build folder
COVERAGE ?= 0
COVERAGE_DIR := $(abspath $(BUILD_DIR))/coverage/$(notdir $(CURDIR))
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
export COVERAGE COVERAGE_DIR

test:
	@mkdir -p $(BUILD_DIR)/sim
	@if [ "$(COVERAGE)" != 0 ]; then echo "test: collecting coverage in $(COVERAGE_DIR)"; rm -rf $(COVERAGE_DIR); fi
	$(PYTHON) -m pytest dv -ra --durations=20 $(PARALLEL)

# Merge and report the coverage of the last make test COVERAGE=1
coverage:
	$(PYTHON) dv/coverage.py $(COVERAGE_DIR) $(COVERAGE_EXCLUSIONS)

# Elaboration check and synthesis
include syn/asap7.mk
include tools/tools.mk

# Layout, equivalence and netlist simulation, outside CI
include tools/pnr.mk

elab: $(BUILDS:%=elab-%)
	@echo "elab: passed on $(BUILDS)"

model:
	$(MAKE) -C model

formal:
	$(MAKE) -C formal all

mutants:
	$(PYTHON) dv/mutants/run.py --ci --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
