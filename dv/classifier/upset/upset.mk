# Upset cases on the classifier testbench, with the upset injector bound into it
UPSET_BUILDS := large small
UPSET_CASE_DIR := dv/tests/cases/classifier/upset
UPSET_CASES := $(sort $(basename $(notdir $(wildcard $(UPSET_CASE_DIR)/*.py))))
UPSET_BENCH_SOURCES := $(CLS_TB_SOURCES) dv/tb/bae_upset_pkg.sv dv/classifier/upset/bae_classifier_upset_injector.sv \
  dv/classifier/upset/bae_classifier_upset_bench.sv
UPSET_CHECK := dv/classifier/upset/bae_classifier_upsets.py
UPSET_SCENARIO := dv/classifier/upset/bae_classifier_upset_scenario.py

# Injector options of each case
UPSET_PLUSARGS_random_mix_upsets := +classifier_upset_period=200 +classifier_upset_seed=6211

# The injector's target list is generated from the elaborated classifier
$(foreach build,$(UPSET_BUILDS),$(eval $(call TB_BUILD_RULE,build/classifier/upset-$(build),bae_classifier_tb,\
  $(CLS_TB_FLAGS) -f rtl/bae_classifier_$(build).f +incdir+build/classifier/upset-$(build) $(UPSET_BENCH_SOURCES),\
  rtl/bae_classifier_$(build).f $(wildcard rtl/*.sv rtl/*.svh) $(UPSET_BENCH_SOURCES) dv/tb/bae_upset_targets.py,\
  $(PYTHON) dv/tb/bae_upset_targets.py --verilator $(VERILATOR) rtl/bae_classifier_$(build).f \
  build/classifier/upset-$(build)/bae_classifier_upset_targets.svh --top bae_classifier \
  --item-type stored_item_t --items-per-segment ITEMS_PER_SCRUB_SEGMENT)))

# Scenario and requested flips, simulation, then the model with the
# injector's log
define UPSET_CASE_RULE
build/classifier/tests/$(1)/$(2)/result: build/classifier/upset-$(1)/bae_classifier_tb $(UPSET_CASE_DIR)/$(2).py \
  $(CLS_MODEL_SOURCES) $(UPSET_CHECK) $(UPSET_SCENARIO)
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/scenario.txt $$(@D)/requests.txt $$(@D)/trace.txt $$(@D)/upsets.txt $$(@D)/coverage.dat
	@seed=$$$$(printf '%s' "classifier/$(1)/$(2)" | cksum | cut -d ' ' -f 1); \
	if $(PYTHON) $(UPSET_SCENARIO) $(UPSET_CASE_DIR)/$(2).py $(1) $$(@D)/scenario.txt $$(@D)/requests.txt \
	     --targets build/classifier/upset-$(1)/bae_classifier_upset_targets.svh > $$(@D)/scenario.log 2>&1 \
	  && timeout $(CLS_SIM_TIMEOUT) build/classifier/upset-$(1)/bae_classifier_tb +scenario=$$(@D)/scenario.txt \
	     +trace=$$(@D)/trace.txt +classifier_upset_requests=$$(@D)/requests.txt \
	     +classifier_upset_log=$$(@D)/upsets.txt $(UPSET_PLUSARGS_$(2)) \
	     $(call SIM_COVERAGE_ARGS,$$(@D)) +verilator+rand+reset+2 +verilator+seed+$$$$((seed % 1000000 + 1)) \
	     > $$(@D)/sim.log 2>&1 \
	  && $(PYTHON) $(UPSET_CHECK) $$(@D)/scenario.txt $$(@D)/trace.txt --upsets $$(@D)/upsets.txt \
	     > $$(@D)/model.log 2>&1; \
	then echo pass > $$@; echo "pass  classifier $(1) $(2)"; \
	else echo fail > $$@; echo "FAIL  classifier $(1) $(2)  (logs in $$(@D))"; fi
endef

$(foreach build,$(UPSET_BUILDS),$(foreach case,$(UPSET_CASES),$(eval $(call UPSET_CASE_RULE,$(build),$(case)))))

# Every run of every case in the builds it names, for make test-classifier
define UPSET_RUNS
$$($(PYTHON) $(CLS_SCENARIO) --runs $(addprefix $(UPSET_CASE_DIR)/,$(addsuffix .py,$(UPSET_CASES))) \
  | while read -r run; do echo "build/classifier/tests/$$run/result"; done)
endef
