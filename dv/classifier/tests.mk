# Trigger classifier: model self-test and top-level cases (make test-classifier)
CLS_BUILDS := large small
CLS_CASE_DIR := dv/tests/cases/classifier
CLS_CASES := $(sort $(basename $(notdir $(wildcard $(CLS_CASE_DIR)/*.py))))
CLS_MODEL := dv/classifier/model/classifier_model.py
CLS_SCENARIO := dv/classifier/model/classifier_scenario.py
CLS_MODEL_SOURCES := $(CLS_MODEL) $(CLS_SCENARIO) dv/model/bae_model.py dv/model/scenario.py

# A hung simulation ends here and counts as failed
CLS_SIM_TIMEOUT ?= 600

CLS_TB_SOURCES := \
  dv/tb/bae_scenario_pkg.sv \
  dv/tb/bae_i2c_master.sv \
  dv/classifier/tb/bae_tree_backdoor.sv \
  dv/classifier/tb/bae_decision_monitor.sv \
  dv/classifier/tb/bae_classifier_tb.sv
# Test-plan cover points, bound into bae_classifier
CLS_TB_SOURCES += dv/classifier/cover/bae_classifier_cover.sv

CLS_TB_FLAGS = --binary --timescale 1ns/100fs --top-module bae_classifier_tb \
  --x-initial unique --x-assign unique --assert +define+BAE_ASSERTIONS_ON -Wno-fatal \
  $(SIM_COVERAGE_FLAGS)

.PHONY: test-classifier cls-tb-large cls-tb-small

cls-tb-large: build/classifier/tb-large/bae_classifier_tb
cls-tb-small: build/classifier/tb-small/bae_classifier_tb

$(foreach build,$(CLS_BUILDS),$(eval $(call TB_BUILD_RULE,build/classifier/tb-$(build),bae_classifier_tb,\
  $(CLS_TB_FLAGS) -f rtl/bae_classifier_$(build).f $(CLS_TB_SOURCES),\
  rtl/bae_classifier_$(build).f $(wildcard rtl/*.sv rtl/*.svh) $(CLS_TB_SOURCES))))

# Model self-test
build/classifier/model-test/result: $(CLS_MODEL_SOURCES) dv/classifier/model/test_classifier_model.py
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/classifier/model/test_classifier_model.py > $(@D)/test.log 2>&1; \
	then echo pass > $@; echo "pass  classifier model self-test"; \
	else echo fail > $@; tail -n 20 $(@D)/test.log; echo "FAIL  classifier model self-test  (log in $(@D))"; fi

# One case on one build: scenario, simulation from a random initial state, model
define CLS_CASE_RULE
build/classifier/tests/$(1)/$(2)/result: build/classifier/tb-$(1)/bae_classifier_tb $(CLS_CASE_DIR)/$(2).py \
  $(CLS_MODEL_SOURCES)
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/scenario.txt $$(@D)/trace.txt $$(@D)/coverage.dat
	@seed=$$$$(printf '%s' "classifier/$(1)/$(2)" | cksum | cut -d ' ' -f 1); \
	if $(PYTHON) $(CLS_SCENARIO) $(CLS_CASE_DIR)/$(2).py $(1) $$(@D)/scenario.txt > $$(@D)/scenario.log 2>&1 \
	  && timeout $(CLS_SIM_TIMEOUT) build/classifier/tb-$(1)/bae_classifier_tb +scenario=$$(@D)/scenario.txt \
	     +trace=$$(@D)/trace.txt $(call SIM_COVERAGE_ARGS,$$(@D)) \
	     +verilator+rand+reset+2 +verilator+seed+$$$$((seed % 1000000 + 1)) > $$(@D)/sim.log 2>&1 \
	  && $(PYTHON) $(CLS_MODEL) $$(@D)/scenario.txt $$(@D)/trace.txt > $$(@D)/model.log 2>&1; \
	then echo pass > $$@; echo "pass  classifier $(1) $(2)"; \
	else echo fail > $$@; echo "FAIL  classifier $(1) $(2)  (logs in $$(@D))"; fi
endef

$(foreach build,$(CLS_BUILDS),$(foreach case,$(CLS_CASES),$(eval $(call CLS_CASE_RULE,$(build),$(case)))))

# Every run of every case in the builds it names. A case that cannot say its
# builds runs in both and fails there.
define CLS_RUNS
$$($(PYTHON) $(CLS_SCENARIO) --runs $(addprefix $(CLS_CASE_DIR)/,$(addsuffix .py,$(CLS_CASES))) \
  | while read -r run; do echo "build/classifier/tests/$$run/result"; done)
endef

# Counts the classifier results in $$results. Runs listed as
# classifier/<build>/<case> in dv/tests/known_failures.txt are reported
# without failing. A missing result (testbench not built) fails.
define CLS_SUMMARY
passed=0; failed=0; known=0; \
for result in $$results; do \
  name=classifier/$${result#build/classifier/tests/}; name=$${name%/result}; \
  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
  elif grep -q "^$$name " dv/tests/known_failures.txt 2>/dev/null; then \
    known=$$((known + 1)); echo "known failure: $$name"; \
  else failed=$$((failed + 1)); echo "failed: $${result%/result}"; fi; \
done; \
echo "$$known known failures (dv/tests/known_failures.txt)"; \
echo "$$passed passed, $$failed failed"; \
test $$failed -eq 0 && test $$passed -gt 0
endef

test-classifier:
	@runs="$(CLS_RUNS)"; \
	test -n "$$runs" || { echo "no classifier runs from $(CLS_CASE_DIR)"; exit 1; }; \
	results="build/classifier/model-test/result $$runs"; \
	$(RUN_RESULTS); \
	$(CLS_SUMMARY)

# Cases on the autoencoder testbench with the classifier on its link, and
# upset cases on this testbench with the upset injector bound into it
include dv/classifier/integration/integration.mk
include dv/classifier/upset/upset.mk
CLS_RUNS += $(INTEGRATION_RESULTS) $(UPSET_RUNS)
