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

.PHONY: coverage

# Reuses the results and data of make test, runs only what is missing, then
# merges every run's data and reports per unit. A run without data fails the
# target unless it is a known failure.
coverage:
	@test "$(BAE_COVERAGE)" = 1 || { echo "coverage: needs BAE_COVERAGE=1"; exit 1; }
	@mkdir -p $(COVERAGE_BUILD)
	@top="$(TOP_RUNS)"; \
	test -n "$$top" || { echo "coverage: no top-level runs from dv/tests/cases"; exit 1; }; \
	results="$$top $(UNIT_RESULTS)"; \
	$(MAKE) --no-print-directory -s -k $(RUN_JOBS) $$results || true; \
	data=""; missing=0; \
	for result in $$results; do \
	  folder=$${result%/result}; name=$${folder#build/tests/}; \
	  if [ -f $$folder/coverage.dat ]; then data="$$data $$folder/coverage.dat"; \
	  elif grep -q "^$$name " dv/tests/known_failures.txt 2>/dev/null; then \
	    echo "no coverage data from $$folder (known failure)"; \
	  else echo "no coverage data from $$folder"; missing=$$((missing + 1)); fi; \
	done; \
	test -n "$$data" || { echo "coverage: no data"; exit 1; }; \
	rm -rf $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/annotated; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $$data > $(COVERAGE_BUILD)/merge.log 2>&1 \
	  || { cat $(COVERAGE_BUILD)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/merged.dat \
	  > $(COVERAGE_BUILD)/annotate.log 2>&1 || { cat $(COVERAGE_BUILD)/annotate.log; exit 1; }; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_BUILD)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --cover-modules $(COVER_MODULES) --details $(COVERAGE_BUILD)/uncovered.txt \
	  | tee $(COVERAGE_BUILD)/report.txt; status=$${PIPESTATUS[0]}; \
	echo "$$(echo $$data | wc -w) runs merged, $$missing runs without data"; \
	test $$status -eq 0 && test $$missing -eq 0
