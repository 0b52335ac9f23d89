# Testbench builds and runs: unit tests, top-level cases and their summaries
VERILATOR ?= verilator
PYTHON ?= python3

# Threads of one Verilator build, which make -j multiplies. The top-level
# testbenches get more, because the large one is the longest build.
VERILATOR_JOBS ?= 2
TOP_VERILATOR_JOBS ?= 4

# Jobs of the runs when given, otherwise those of the calling make
TOP_JOBS ?=
RUN_JOBS = $(if $(TOP_JOBS),-j $(TOP_JOBS))

# With STOP_AT_FAILURE=yes a failed run fails its recipe and the runs after it
# are not started. Mutant copies set it, because one failed run already kills
# the row, and a unit test then skips the build of its second testbench.
STOP_AT_FAILURE ?= no
RUN_FAILED = $(if $(filter yes,$(STOP_AT_FAILURE)),; exit 1)
RUN_KEEP_GOING = $(if $(filter yes,$(STOP_AT_FAILURE)),,-k)

.PHONY: FORCE
FORCE:

# One testbench build: $(1) folder, $(2) binary, $(3) Verilator arguments,
# $(4) prerequisites, $(5) an optional step before Verilator, $(6) Verilator
# threads if not VERILATOR_JOBS. A failed build leaves no binary, so its runs
# leave no result. The flags file changes only
# with the arguments, so a change of BAE_COVERAGE or of a flag rebuilds the
# testbench.
define TB_BUILD_RULE
$(1)/$(2): $(4) $(1)/flags.txt
	@mkdir -p $(1)
	@rm -f $$@
	@echo "verilate $(1)"
	@$(if $(5),$(5) &&) $(VERILATOR) -j $(or $(6),$(VERILATOR_JOBS)) $(3) $(call TB_OPT,$(1)) --Mdir $(1) -o $(2) \
	  > $(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; echo "FAIL  build $(1)  (log in $(1)/build.log)"; exit 1; }

$(1)/flags.txt: FORCE
	@mkdir -p $(1)
	@echo '$(3)$(if $(call TB_OPT,$(1)), $(call TB_OPT,$(1)))' | cmp -s - $$@ \
	  || echo '$(3)$(if $(call TB_OPT,$(1)), $(call TB_OPT,$(1)))' > $$@
endef

# Unit testbenches whose runs take a few seconds at most are compiled at
# -O0, which costs less in the runs than it saves in the build. The store
# benches simulate for longer, and the I2C bench gains as much in its build
# as it loses in its run, so they keep Verilator's default. An OPT_FAST given
# to make, as in the mutant copies, applies to every testbench instead.
TB_QUICK_BUILDS ?= build/unit/%
TB_QUICK_EXCEPT ?= build/unit/store/% build/unit/tree_store/% build/unit/i2c/%
TB_QUICK_OPT ?= -O0
TB_OPT = $(if $(filter undefined default,$(origin OPT_FAST)),$(if $(filter $(TB_QUICK_BUILDS),$(1)),$(if \
  $(filter $(TB_QUICK_EXCEPT),$(1)),,-MAKEFLAGS OPT_FAST=$(TB_QUICK_OPT))))

# Unit tests
# Each unit.mk builds its testbench once per build and adds one rule per run:
# $(1) unit, $(2) build, $(3) run, $(4) binary, $(5) run arguments.
UNIT_RESULTS :=

define UNIT_RUN_RULE
UNIT_RESULTS_$(1) += build/unit/$(1)/$(2)/$(3)/result
UNIT_RESULTS += build/unit/$(1)/$(2)/$(3)/result

build/unit/$(1)/$(2)/$(3)/result: $(4)
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/coverage.dat
	@if $(4) $(5) $(call SIM_COVERAGE_ARGS,$$(@D)) > $$(@D)/sim.log 2>&1; \
	then echo pass > $$@; echo "pass  unit $(1) $(2) $(3)"; \
	else echo fail > $$@; tail -n 20 $$(@D)/sim.log; echo "FAIL  unit $(1) $(2) $(3)  (log in $$(@D))"$(RUN_FAILED); fi
endef

UNIT_NAMES = $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))

# Top-level tests: one testbench per build, each case in the builds it names
TOP_BUILDS := large small
TOP_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.py))))

TB_SOURCES := \
  dv/tb/bae_scenario_pkg.sv \
  dv/tb/bae_deserializer.sv \
  dv/tb/bae_link_monitor.sv \
  dv/tb/bae_fcmd_source.sv \
  dv/tb/bae_i2c_master.sv \
  dv/tb/bae_store_backdoor.sv \
  dv/tb/bae_upset_pkg.sv \
  dv/tb/bae_upset_injector.sv \
  dv/tb/bae_cover.sv \
  dv/tb/bae_i2c_cover.sv \
  dv/tb/bae_tb.sv
TB_INCLUDES := dv/tb/bae_store_backdoor_tasks.svh

# Warnings in the testbench models go to build.log and do not stop the build,
# because the RTL is linted on its own with -Wall.
TB_FLAGS = --binary --timescale 1ns/100fs --top-module bae_tb +incdir+dv/tb \
  --x-initial unique --x-assign unique --assert +define+BAE_ASSERTIONS_ON -Wno-fatal \
  $(SIM_COVERAGE_FLAGS)

# Cases that run with upsets injected
TOP_PLUSARGS_upset_injection := +upset_period=200 +upset_seed=6021

.PHONY: test unit test-top test-long test-top-small tb-large tb-small

tb-large: build/tb-large/bae_tb
tb-small: build/tb-small/bae_tb

# The injector's list of protected copies is taken from the elaborated design
# in the same recipe, so that the long build of the large testbench is the
# first job that make -j starts
$(foreach build,$(TOP_BUILDS),$(eval $(call TB_BUILD_RULE,build/tb-$(build),bae_tb,\
  $(TB_FLAGS) -f rtl/bae_$(build).f +incdir+build/tb-$(build) $(TB_SOURCES),\
  rtl/bae_$(build).f $(wildcard rtl/*.sv rtl/*.svh) $(TB_SOURCES) $(TB_INCLUDES) dv/tb/bae_upset_targets.py \
  dv/coverage/coverage.vlt,\
  $(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_$(build).f \
  build/tb-$(build)/bae_upset_targets.svh,$(TOP_VERILATOR_JOBS))))

# One case on one build: scenario, simulation from a random initial state, model
define TOP_CASE_RULE
build/tests/$(1)/$(2)/result: build/tb-$(1)/bae_tb dv/tests/cases/$(2).py dv/model/scenario.py \
  dv/model/bae_model.py
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/scenario.txt $$(@D)/trace.txt $$(@D)/upsets.txt $$(@D)/coverage.dat
	@seed=$$$$(printf '%s' "$(1)/$(2)" | cksum | cut -d ' ' -f 1); \
	if $(PYTHON) dv/model/scenario.py dv/tests/cases/$(2).py $(1) $$(@D)/scenario.txt \
	     > $$(@D)/scenario.log 2>&1 \
	  && build/tb-$(1)/bae_tb +scenario=$$(@D)/scenario.txt +trace=$$(@D)/trace.txt \
	     +upset_log=$$(@D)/upsets.txt $(TOP_PLUSARGS_$(2)) $(call SIM_COVERAGE_ARGS,$$(@D)) \
	     +verilator+rand+reset+2 +verilator+seed+$$$$((seed % 1000000 + 1)) > $$(@D)/sim.log 2>&1 \
	  && $(PYTHON) dv/model/bae_model.py $$(@D)/scenario.txt $$(@D)/trace.txt --upsets $$(@D)/upsets.txt \
	     > $$(@D)/model.log 2>&1; \
	then echo pass > $$@; echo "pass  $(1) $(2)"; \
	else echo fail > $$@; echo "FAIL  $(1) $(2)  (logs in $$(@D))"$(RUN_FAILED); fi
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))

# Shell steps shared by the targets below.
# TOP_RUNS lists build/tests/<build>/<case>/result for every case in each
# build it names, in TOP_BUILDS, and either only the long runs (TOP_LONG=yes)
# or none of them. A case that cannot say its builds runs in both.
TOP_LONG ?= no

define TOP_RUNS
$$($(PYTHON) dv/model/scenario.py --runs $(addprefix dv/tests/cases/,$(addsuffix .py,$(TOP_CASES))) \
  | while read -r run; do \
      long=no; grep -q "^$$run " dv/tests/long_cases.txt && long=yes; \
      [ "$$long" = "$(TOP_LONG)" ] || continue; \
      case " $(TOP_BUILDS) " in *" $${run%%/*} "*) echo "build/tests/$$run/result" ;; esac; \
    done)
endef

# Removes the results in $$results with their coverage data and makes them again
define RUN_RESULTS
for result in $$results; do rm -f $$result $${result%/result}/coverage.dat; done; \
$(MAKE) --no-print-directory $(RUN_KEEP_GOING) $(RUN_JOBS) $$results || true
endef

# Counts the results in $$results. A missing result (testbench not built)
# is a failure, and top-level runs in dv/tests/known_failures.txt are reported
# without failing.
define RESULT_SUMMARY
passed=0; failed=0; known=0; \
for result in $$results; do \
  name=$${result#build/tests/}; name=$${name%/result}; \
  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
  elif grep -q "^$$name " dv/tests/known_failures.txt 2>/dev/null; then \
    known=$$((known + 1)); echo "known failure: $$name"; \
  else failed=$$((failed + 1)); echo "failed: $${result%/result}"; fi; \
done; \
echo "$$known known failures (dv/tests/known_failures.txt)"; \
echo "$$passed passed, $$failed failed"; \
test $$failed -eq 0 && test $$passed -gt 0
endef

# Runs that take longest, as their result files. They start first, and
# after them every run of the large testbench, whose build is the longest.
TEST_FIRST ?= build/tests/small/i2c_bank_load_standard/result build/tests/small/i2c_bank_load_fmplus/result

# Puts the results in $$results in that order
define FIRST_RESULTS
first=""; large=""; rest=""; \
for result in $$results; do \
  case " $(TEST_FIRST) " in *" $$result "*) first="$$first $$result"; continue ;; esac; \
  case $$result in build/tests/large/*) large="$$large $$result" ;; *) rest="$$rest $$result" ;; esac; \
done; \
results="$$first $$large $$rest"
endef

# Every unit test, top-level case and classifier run in one make, so they
# all run in parallel, then the classifier's summary and the autoencoder's
test:
	@top="$(TOP_RUNS)"; \
	test -n "$$top" || { echo "no top-level runs from dv/tests/cases"; exit 1; }; \
	runs="$(CLS_RUNS)"; \
	test -n "$$runs" || { echo "no classifier runs from $(CLS_CASE_DIR)"; exit 1; }; \
	classifier="build/classifier/model-test/result $$runs"; \
	results="$$top $(UNIT_RESULTS) $$classifier"; \
	$(FIRST_RESULTS); \
	$(RUN_RESULTS); \
	status=0; \
	results="$$classifier"; \
	( $(CLS_SUMMARY) ) || status=1; \
	results="$$top $(UNIT_RESULTS)"; \
	( $(RESULT_SUMMARY) ) || status=1; \
	exit $$status

unit:
	@results="$(UNIT_RESULTS)"; \
	$(RUN_RESULTS); \
	$(RESULT_SUMMARY)

# The small build's runs come first, because its testbench builds faster
define UNIT_TARGET_RULE
.PHONY: unit-$(1)
unit-$(1):
	@results="$$(filter build/unit/$(1)/small/%,$$(UNIT_RESULTS_$(1))) \
	  $$(filter-out build/unit/$(1)/small/%,$$(UNIT_RESULTS_$(1)))"; \
	$$(RUN_RESULTS); \
	$$(RESULT_SUMMARY)
endef

test-top:
	@results="$(TOP_RUNS)"; \
	test -n "$$results" || { echo "no top-level runs from dv/tests/cases"; exit 1; }; \
	$(RUN_RESULTS); \
	$(RESULT_SUMMARY)

# Runs listed in dv/tests/long_cases.txt are left to test-long
test-long:
	@$(MAKE) --no-print-directory test-top TOP_LONG=yes

# The small build alone, for mutant runs
test-top-small:
	@$(MAKE) --no-print-directory test-top TOP_BUILDS=small
