# Baelo-AE build, lint and test entry points
SHELL := /bin/bash
BUILDS := large small
BUILD_DIR := build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test unit ci clean

all: lint elab test

# Self-checking unit and top-level tests
test: unit test-top

# Lint: Verilator -Wall and slang on each build
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module bae_top -f rtl/bae_$$b.f \
	    rtl/lint_waivers.vlt || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint slang $$b"; \
	  $(SLANG) -q -f rtl/bae_$$b.f --top bae_top -Wextra -Werror || exit 1; \
	done

# Elaboration checks in Yosys
elab:
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  BAE_BUILD=$$b $(YOSYS) -q -c syn/elab.tcl || exit 1; \
	done

include $(wildcard dv/unit/*/unit.mk)
-include dv/tests.mk
-include syn/synth.mk
-include dv/netlist/netlist.mk
-include syn/power.mk
-include formal/formal.mk
include dv/mutants/mutants.mk

UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,unit-%,$(wildcard dv/unit/*/unit.mk))

unit: $(UNIT_TARGETS)

# Everything CI runs; each step reports, and the run fails if any step fails
CI_STEPS ?= lint elab unit test-top formal mutants

ci:
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  echo "=== $$step"; \
	  if $(MAKE) --no-print-directory $$step; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "=== $$step FAILED"; fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD_DIR)
