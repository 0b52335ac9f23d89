# Line, branch and cover-point coverage over the unit tests and top-level cases
VERILATOR_COVERAGE ?= verilator_coverage

# With BAE_COVERAGE=1 every testbench is built with coverage and every run
# writes coverage.dat next to its result. BAE_COVERAGE=0 builds without it,
# for mutant runs and quick checks.
BAE_COVERAGE ?= 1

# Coverage counters keep Verilator from splitting always_comb blocks, which
# it reports as UNOPTFLAT where a block feeds itself through another unit
# (the I2C write strobe and its acknowledge). That costs speed, not accuracy.
ifeq ($(BAE_COVERAGE),1)
SIM_COVERAGE_FLAGS = --coverage-line --coverage-user -Wno-UNOPTFLAT dv/coverage/coverage.vlt
SIM_COVERAGE_ARGS = +verilator+coverage+file+$(1)/coverage.dat
else
SIM_COVERAGE_FLAGS =
SIM_COVERAGE_ARGS =
endif

COVERAGE_BUILD := build/coverage

# Bind modules whose cover points the merged data must hold
COVER_MODULES := bae_cover,bae_i2c_cover,bae_store_cover
CLASSIFIER_COVER_MODULES := bae_classifier_cover

# Unit tests of the classifier, whose data go into the classifier's report
# only
CLASSIFIER_COVERAGE_UNITS := classifier_control tree_store tree_evaluator
CLASSIFIER_UNIT_RESULTS = $(foreach unit,$(CLASSIFIER_COVERAGE_UNITS),$(UNIT_RESULTS_$(unit)))

.PHONY: coverage coverage-autoencoder coverage-classifier

coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-autoencoder || status=1; \
	$(MAKE) --no-print-directory coverage-classifier || status=1; \
	exit $$status

# One report: $(1) folder, $(2) shell words that give the results, $(3)
# report options. Reuses the results and data of make test, runs only what is
# missing, then merges every run's data and reports per unit. A run without
# data fails the target unless it is a known failure.
define COVERAGE_REPORT
	@test "$(BAE_COVERAGE)" = 1 || { echo "coverage: needs BAE_COVERAGE=1"; exit 1; }
	@mkdir -p $(1)
	@results="$(2)"; \
	test -n "$$results" || { echo "coverage: no runs"; exit 1; }; \
	$(MAKE) --no-print-directory -s -k $(RUN_JOBS) $$results || true; \
	data=""; missing=0; \
	for result in $$results; do \
	  folder=$${result%/result}; name=$${folder#build/}; name=$${name/tests\//}; \
	  if [ -f $$folder/coverage.dat ]; then data="$$data $$folder/coverage.dat"; \
	  elif grep -q "^$$name " dv/tests/known_failures.txt 2>/dev/null; then \
	    echo "no coverage data from $$folder (known failure)"; \
	  else echo "no coverage data from $$folder"; missing=$$((missing + 1)); fi; \
	done; \
	test -n "$$data" || { echo "coverage: no data"; exit 1; }; \
	rm -rf $(1)/merged.dat $(1)/annotated; \
	$(VERILATOR_COVERAGE) --write $(1)/merged.dat $$data > $(1)/merge.log 2>&1 \
	  || { cat $(1)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(1)/annotated $(1)/merged.dat \
	  > $(1)/annotate.log 2>&1 || { cat $(1)/annotate.log; exit 1; }; \
	$(PYTHON) dv/coverage/report.py $(1)/merged.dat $(3) --details $(1)/uncovered.txt \
	  | tee $(1)/report.txt; status=$${PIPESTATUS[0]}; \
	echo "$$(echo $$data | wc -w) runs merged, $$missing runs without data"; \
	test $$status -eq 0 && test $$missing -eq 0
endef

# The autoencoder: its top-level cases and the other unit tests
coverage-autoencoder:
	@top="$(TOP_RUNS)"; \
	test -n "$$top" || { echo "coverage: no top-level runs from dv/tests/cases"; exit 1; }
	$(call COVERAGE_REPORT,$(COVERAGE_BUILD),$(TOP_RUNS) $(filter-out $(CLASSIFIER_UNIT_RESULTS),$(UNIT_RESULTS)),\
	  --exclusions dv/coverage/exclusions.txt --cover-modules $(COVER_MODULES))

# The classifier: its cases, the integration runs and its unit tests
coverage-classifier:
	$(call COVERAGE_REPORT,$(COVERAGE_BUILD)/classifier,$(CLS_RUNS) $(CLASSIFIER_UNIT_RESULTS),\
	  --block classifier --exclusions dv/coverage/classifier_exclusions.txt \
	  --cover-modules $(CLASSIFIER_COVER_MODULES))
