# Baelo-AE build, lint and test entry points
SHELL := /bin/bash
BUILDS := large small
BUILD_DIR := build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab ci clean

all: lint elab test

# Lint: Verilator -Wall and slang on each build of each block, as
# <file list>:<top>
LINT_BUILDS := $(foreach b,$(BUILDS),bae_$(b):bae_top bae_classifier_$(b):bae_classifier)

lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build#*:}; \
	  echo "lint verilator $$list"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top -f rtl/$$list.f \
	    rtl/lint_waivers.vlt || exit 1; \
	done

lint-slang:
	@for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build#*:}; \
	  echo "lint slang $$list"; \
	  $(SLANG) -q -f rtl/$$list.f --top $$top -Wextra -Werror || exit 1; \
	done

# Elaboration checks in Yosys
elab:
	@for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build#*:}; \
	  echo "elab $$list"; \
	  BAE_FILE_LIST=rtl/$$list.f BAE_TOP=$$top $(YOSYS) -q -c syn/elab.tcl || exit 1; \
	done

# Tests: unit tests, top-level cases and coverage (make test, unit, unit-<name>,
# test-top, test-long, coverage)
include dv/coverage/coverage.mk
include dv/tests.mk
include dv/classifier/tests.mk
test: test-classifier
include $(wildcard dv/unit/*/unit.mk)
$(foreach unit,$(UNIT_NAMES),$(eval $(call UNIT_TARGET_RULE,$(unit))))

-include syn/synth.mk
-include syn/pnr.mk
-include dv/netlist/netlist.mk
-include syn/power.mk
-include formal/formal.mk
include dv/mutants/mutants.mk

# Everything CI runs; each step reports, and the run fails if any step fails.
# Coverage comes right after test, whose runs and data it reuses.
CI_STEPS ?= lint elab test coverage formal mutants
CI_JOBS ?= $(shell nproc)

ci:
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  echo "=== $$step"; \
	  if $(MAKE) --no-print-directory -j $(CI_JOBS) $$step; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "=== $$step FAILED"; fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD_DIR)
