# Top-level tests: one testbench per build, each case in the builds it names
VERILATOR ?= verilator
PYTHON ?= python3

TOP_BUILDS := large small
TOP_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.py))))
TOP_JOBS ?= $(shell nproc)

TB_SOURCES := \
  dv/tb/bae_deserializer.sv \
  dv/tb/bae_link_monitor.sv \
  dv/tb/bae_fcmd_source.sv \
  dv/tb/bae_i2c_master.sv \
  dv/tb/bae_store_backdoor.sv \
  dv/tb/bae_upset_injector.sv \
  dv/tb/bae_tb.sv

# Warnings in the testbench models go to build.log and do not stop the build,
# because the RTL is linted on its own with -Wall.
TB_FLAGS := --binary -j 0 --timescale 1ns/100fs --top-module bae_tb \
  --x-initial unique --x-assign unique --assert +define+BAE_ASSERTIONS_ON -Wno-fatal

# Cases that run with upsets injected
TOP_PLUSARGS_upset_injection := +upset_period=200 +upset_seed=6021

TOP_RESULTS := $(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),build/tests/$(build)/$(case)/result))

.PHONY: test-top tb-large tb-small $(TOP_RESULTS)

tb-large: build/tb-large/bae_tb
tb-small: build/tb-small/bae_tb

# The injector's list of protected copies is taken from the elaborated design
build/tb-%/bae_tb: rtl/bae_%.f $(wildcard rtl/*.sv rtl/*.svh) $(TB_SOURCES) dv/tb/bae_upset_targets.py
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_$*.f $(@D)/bae_upset_targets.svh
	$(VERILATOR) $(TB_FLAGS) -f rtl/bae_$*.f +incdir+$(@D) $(TB_SOURCES) -Mdir $(@D) -o bae_tb > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# One case on one build: scenario, simulation from a random initial state, model
define TOP_CASE_RULE
build/tests/$(1)/$(2)/result: build/tb-$(1)/bae_tb
	@mkdir -p $$(@D)
	@rm -f $$(@D)/scenario.txt $$(@D)/trace.txt $$(@D)/upsets.txt
	@seed=$$$$(printf '%s' "$(1)/$(2)" | cksum | cut -d ' ' -f 1); \
	if $(PYTHON) dv/model/scenario.py dv/tests/cases/$(2).py $(1) $$(@D)/scenario.txt \
	     > $$(@D)/scenario.log 2>&1 \
	  && build/tb-$(1)/bae_tb +scenario=$$(@D)/scenario.txt +trace=$$(@D)/trace.txt \
	     +upset_log=$$(@D)/upsets.txt $(TOP_PLUSARGS_$(2)) \
	     +verilator+rand+reset+2 +verilator+seed+$$$$((seed % 1000000 + 1)) > $$(@D)/sim.log 2>&1 \
	  && $(PYTHON) dv/model/bae_model.py $$(@D)/scenario.txt $$(@D)/trace.txt --upsets $$(@D)/upsets.txt \
	     > $$(@D)/model.log 2>&1; \
	then echo pass > $$@; echo "pass  $(1) $(2)"; \
	else echo fail > $$@; echo "FAIL  $(1) $(2)  (logs in $$(@D))"; fi
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))

# Each case names the builds it runs in. A case that cannot say so runs in
# both and fails there, and a case whose testbench does not build leaves no
# result, which also counts as failed.
test-top:
	@rm -f $(TOP_RESULTS)
	@test -n "$(TOP_CASES)" || { echo "no top-level cases in dv/tests/cases"; echo "0 passed, 1 failed"; exit 1; }
	@results=""; \
	for case in $(TOP_CASES); do \
	  builds=$$($(PYTHON) dv/model/scenario.py --builds dv/tests/cases/$$case.py 2>/dev/null) || builds="$(TOP_BUILDS)"; \
	  for build in $$builds; do \
	    long=no; grep -q "^$$build/$$case " dv/tests/long_cases.txt && long=yes; \
	    [ "$$long" = "$(TOP_LONG)" ] || continue; \
	    case " $(TOP_BUILDS) " in *" $$build "*) results="$$results build/tests/$$build/$$case/result" ;; esac; \
	  done; \
	done; \
	$(MAKE) --no-print-directory -k -j $(TOP_JOBS) $$results || true; \
	passed=0; failed=0; known=0; \
	for result in $$results; do \
	  name=$${result#build/tests/}; name=$${name%/result}; \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
	  elif grep -q "^$$name " dv/tests/known_failures.txt 2>/dev/null; then \
	    known=$$((known + 1)); echo "known failure: $$name"; \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$known known failures (dv/tests/known_failures.txt)"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Runs listed in dv/tests/long_cases.txt are left to test-long
TOP_LONG ?= no

.PHONY: test-long
test-long:
	@$(MAKE) --no-print-directory test-top TOP_LONG=yes

# The small build alone, for mutant runs
.PHONY: test-top-small
test-top-small:
	@$(MAKE) --no-print-directory test-top TOP_BUILDS=small
