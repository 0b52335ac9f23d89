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
# <file list>:<top>. Each build is a target of its own, so make -j runs them
# side by side.
LINT_BUILDS := $(foreach b,$(BUILDS),bae_$(b):bae_top bae_classifier_$(b):bae_classifier)
LINT_LISTS := $(foreach build,$(LINT_BUILDS),$(firstword $(subst :, ,$(build))))
LINT_TOP = $(lastword $(subst :, ,$(filter $(1):%,$(LINT_BUILDS))))

.PHONY: $(addprefix lint-verilator-,$(LINT_LISTS)) $(addprefix lint-slang-,$(LINT_LISTS)) \
  $(addprefix elab-,$(LINT_LISTS))

lint: lint-verilator lint-slang
lint-verilator: $(addprefix lint-verilator-,$(LINT_LISTS))
lint-slang: $(addprefix lint-slang-,$(LINT_LISTS))

$(addprefix lint-verilator-,$(LINT_LISTS)): lint-verilator-%:
	@echo "lint verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module $(call LINT_TOP,$*) -f rtl/$*.f rtl/lint_waivers.vlt

$(addprefix lint-slang-,$(LINT_LISTS)): lint-slang-%:
	@echo "lint slang $*"
	@$(SLANG) -q -f rtl/$*.f --top $(call LINT_TOP,$*) -Wextra -Werror

# Elaboration checks in Yosys
elab: $(addprefix elab-,$(LINT_LISTS))

$(addprefix elab-,$(LINT_LISTS)): elab-%:
	@echo "elab $*"
	@BAE_FILE_LIST=rtl/$*.f BAE_TOP=$(call LINT_TOP,$*) $(YOSYS) -q -c syn/elab.tcl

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
