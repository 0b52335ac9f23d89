# Baelo-AE build, lint and test entry points
SHELL := /bin/bash
BUILDS := large small
BUILD_DIR := build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Compiler cache for Verilator's C++, which its makefile takes from OBJCACHE.
# Every testbench and mutant copy compiles the same runtime library, so all
# but the first take it from the cache. The folder is an absolute path, so
# that the mutant copies share it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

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
include $(wildcard dv/unit/*/unit.mk)
$(foreach unit,$(UNIT_NAMES),$(eval $(call UNIT_TARGET_RULE,$(unit))))

-include syn/synth.mk
-include syn/pnr.mk
-include dv/netlist/netlist.mk
-include syn/power.mk
-include formal/formal.mk
include dv/mutants/mutants.mk

# Everything CI runs. The steps share one make and its job slots, so that
# the long ones start at once and the short ones fill the gaps. Each step's
# output goes to its own log, which is printed whole when the step ends.
# Coverage starts when test is done, whose runs and data it reuses.
CI_STEPS ?= test mutants formal lint elab coverage
CI_JOBS ?= $(shell nproc)
CI_BUILD := $(BUILD_DIR)/ci

.PHONY: $(addprefix ci-,$(CI_STEPS))

ci:
	@rm -rf $(CI_BUILD)
	@mkdir -p $(CI_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(CI_JOBS) FORMAL_JOBS= MUTANT_JOBS= $(addprefix ci-,$(CI_STEPS)); \
	passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  if [ "$$(cat $(CI_BUILD)/$$step.status 2>/dev/null)" = passed ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed in $$(($$(date +%s) - start)) s with $(CI_JOBS) jobs"; \
	test $$failed -eq 0

ci-coverage: $(filter ci-test,$(addprefix ci-,$(CI_STEPS)))

# The proofs have a time limit, so they run first with the job slots to
# themselves
$(filter-out ci-formal,$(addprefix ci-,$(CI_STEPS))): $(filter ci-formal,$(addprefix ci-,$(CI_STEPS)))

# One step, then its log under a lock, so that two steps ending together
# do not mix their lines
$(addprefix ci-,$(CI_STEPS)): ci-%:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(CI_BUILD)/$*.log 2>&1; then status=passed; else status=failed; fi; \
	seconds=$$(($$(date +%s) - start)); \
	echo $$status > $(CI_BUILD)/$*.status; \
	{ echo "=== $*"; cat $(CI_BUILD)/$*.log; \
	  if [ $$status = passed ]; then echo "--- $* took $$seconds s"; \
	  else echo "=== $* FAILED after $$seconds s"; fi; } > $(CI_BUILD)/$*.report; \
	flock $(CI_BUILD)/print.lock cat $(CI_BUILD)/$*.report

clean:
	rm -rf $(BUILD_DIR)
