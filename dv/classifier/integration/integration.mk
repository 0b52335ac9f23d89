# Integration cases: the autoencoder testbench with the classifier bound to its link
INTEGRATION_BUILDS := small
INTEGRATION_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/classifier/integration/*.py))))
INTEGRATION_SOURCES := $(TB_SOURCES) dv/classifier/upset/bae_classifier_upset_injector.sv \
  dv/classifier/cover/bae_classifier_cover.sv dv/classifier/integration/bae_classifier_integration.sv
INTEGRATION_SCRIPT := dv/classifier/integration/bae_classifier_integration.py
CLASSIFIER_MODEL_FILES := $(wildcard dv/classifier/model/*.py)

.PHONY: test-classifier-integration

# One Verilator run takes both blocks, so the shared primitives and bae_pkg
# are listed once
build/classifier/integration-%/integration.f: rtl/bae_%.f rtl/bae_classifier_%.f
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' $^ > $@

$(foreach build,$(INTEGRATION_BUILDS),$(eval $(call TB_BUILD_RULE,build/classifier/integration-$(build),bae_tb,\
  $(TB_FLAGS) -f build/classifier/integration-$(build)/integration.f \
  +incdir+build/classifier/integration-$(build) $(INTEGRATION_SOURCES),\
  build/classifier/integration-$(build)/integration.f $(wildcard rtl/*.sv rtl/*.svh) $(INTEGRATION_SOURCES) $(TB_INCLUDES) \
  dv/tb/bae_upset_targets.py dv/coverage/coverage.vlt,\
  $(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_$(build).f \
  build/classifier/integration-$(build)/bae_upset_targets.svh && \
  $(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_classifier_$(build).f \
  build/classifier/integration-$(build)/bae_classifier_upset_targets.svh --top bae_classifier \
  --instance u_classifier --item-type stored_item_t --items-per-segment ITEMS_PER_SCRUB_SEGMENT)))

# Scenarios of both blocks, the run, the autoencoder model with its
# expected link words, then the classifier model on those words
define INTEGRATION_CASE_RULE
build/classifier/tests/$(1)/$(2)/result: build/classifier/integration-$(1)/bae_tb \
  dv/tests/cases/classifier/integration/$(2).py $(INTEGRATION_SCRIPT) $(CLASSIFIER_MODEL_FILES) dv/model/scenario.py \
  dv/model/bae_model.py
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/*.txt $$(@D)/coverage.dat
	@seed=$$$$(printf '%s' "classifier/$(1)/$(2)" | cksum | cut -d ' ' -f 1); \
	if $(PYTHON) $(INTEGRATION_SCRIPT) scenario dv/tests/cases/classifier/integration/$(2).py $(1) $$(@D) \
	     --targets build/classifier/integration-$(1)/bae_classifier_upset_targets.svh > $$(@D)/scenario.log 2>&1 \
	  && build/classifier/integration-$(1)/bae_tb +scenario=$$(@D)/scenario.txt +trace=$$(@D)/trace.txt \
	     +classifier_scenario=$$(@D)/classifier.txt +classifier_trace=$$(@D)/classifier_trace.txt \
	     $$$$(cat $$(@D)/plusargs.txt) \
	     $(call SIM_COVERAGE_ARGS,$$(@D)) +verilator+rand+reset+2 +verilator+seed+$$$$((seed % 1000000 + 1)) \
	     > $$(@D)/sim.log 2>&1 \
	  && $(PYTHON) dv/model/bae_model.py $$(@D)/scenario.txt $$(@D)/trace.txt --expected $$(@D)/expected.txt \
	     > $$(@D)/model.log 2>&1 \
	  && $(PYTHON) $(INTEGRATION_SCRIPT) check dv/tests/cases/classifier/integration/$(2).py $$(@D) \
	     > $$(@D)/classifier_model.log 2>&1; \
	then echo pass > $$@; echo "pass  classifier $(1) $(2)"; \
	else echo fail > $$@; echo "FAIL  classifier $(1) $(2)  (logs in $$(@D))"; fi
endef

$(foreach build,$(INTEGRATION_BUILDS),$(foreach case,$(INTEGRATION_CASES),\
  $(eval $(call INTEGRATION_CASE_RULE,$(build),$(case)))))

INTEGRATION_RESULTS := $(foreach build,$(INTEGRATION_BUILDS),$(foreach case,$(INTEGRATION_CASES),\
  build/classifier/tests/$(build)/$(case)/result))

# These runs alone, reported as in make test-classifier
test-classifier-integration:
	@results="$(INTEGRATION_RESULTS)"; \
	test -n "$$results" || { echo "no cases in dv/tests/cases/classifier/integration"; exit 1; }; \
	for result in $$results; do rm -f $$result $${result%/result}/coverage.dat; done; \
	$(MAKE) --no-print-directory -k $(RUN_JOBS) $$results || true; \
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
