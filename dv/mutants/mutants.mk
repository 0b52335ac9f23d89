# Mutant runs: every row of dv/mutants/mutants.tsv whose unit is in MUTANT_UNITS
MUTANT_UNITS ?= bae_lane_rx bae_input_capture bae_sequencer bae_weight_store bae_fcmd_decoder \
  bae_i2c_bus bae_i2c_regs bae_conv_layer bae_dense_layer bae_mac_array bae_framer \
  bae_link_receiver bae_decision_sequencer bae_tree_store bae_store_banks bae_tree_evaluator \
  bae_score_unit bae_classifier_regs
MUTANT_JOBS ?= $(shell nproc)
MUTANT_JOB_FLAGS = $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS))
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD_DIR)/mutants

# Given to make in every copy. The copies run side by side, so each builds with
# one thread and without coverage, and a variable that a makefile does not use
# is harmless. The OPT_ variables reach the C++ build that Verilator runs, where
# -O0 halves the compile time and costs less than it saves on these short runs.
MUTANT_MAKE_FLAGS ?= BAE_COVERAGE=0 VERILATOR_JOBS=1 TOP_JOBS=1 \
  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 CLS_SIM_TIMEOUT=86400

# The classifier cases stop a simulation after CLS_SIM_TIMEOUT seconds and
# fail it. A hung mutant must end as a time-out of run.sh instead, which is
# no kill, so the limit above is far beyond that of run.sh.

# Flags added for one test. The large store bench simulates for about 100 s
# of CPU time at -O0 and 20 s at -O1, which is worth the longer compile.
MUTANT_MAKE_FLAGS_unit-store ?= OPT_FAST=-O1 OPT_GLOBAL=-O1

# Tests whose benches take longest start first, and so do their rows
MUTANT_SLOW_TESTS ?= unit-store test-classifier-small-register_map unit-tree_store

# Rows as id:test, read when make starts
MUTANT_ROWS := $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" \
  'BEGIN { split(units, list, " "); for (u in list) keep[list[u]] = 1 } \
   !/^\#/ && $$1 != "id" && keep[$$3] { print $$1 ":" $$7 }' $(MUTANT_TABLE))
MUTANT_ROWS_ORDERED := $(filter $(addprefix %:,$(MUTANT_SLOW_TESTS)),$(MUTANT_ROWS)) \
  $(filter-out $(addprefix %:,$(MUTANT_SLOW_TESTS)),$(MUTANT_ROWS))
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS_ORDERED),$(firstword $(subst :, ,$(row))))
MUTANT_ALL_TESTS := $(sort $(foreach row,$(MUTANT_ROWS),$(lastword $(subst :, ,$(row)))))
MUTANT_TESTS := $(filter $(MUTANT_SLOW_TESTS),$(MUTANT_ALL_TESTS)) \
  $(filter-out $(MUTANT_SLOW_TESTS),$(MUTANT_ALL_TESTS))

MUTANT_BASE_RESULTS := $(addprefix $(MUTANT_BUILD)/results/base-,$(MUTANT_TESTS))

# Survivors listed in equivalent.tsv are proved equal to the unchanged RTL
MUTANT_EQUIVALENT_IDS := $(shell awk -F'\t' '!/^\#/ && NF > 1 { print $$1 }' dv/mutants/equivalent.tsv)
MUTANT_EQUIVALENT_RESULTS := $(addprefix $(MUTANT_BUILD)/results/equivalent-,$(MUTANT_EQUIVALENT_IDS))
MUTANT_RESULTS := $(addprefix $(MUTANT_BUILD)/results/,$(MUTANT_IDS))
MUTANT_MAKE := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

export MUTANT_TABLE MUTANT_BUILD MUTANT_MAKE_FLAGS

.PHONY: mutants $(MUTANT_BASE_RESULTS) $(MUTANT_RESULTS) $(MUTANT_EQUIVALENT_RESULTS)

$(MUTANT_EQUIVALENT_RESULTS): $(MUTANT_BUILD)/results/equivalent-%:
	@dv/mutants/prove_equivalent.sh $* > /dev/null
	@cat $@

# Proof of one row alone, listed in equivalent.tsv or not. Fails unless proved.
mutant-proof-%:
	@dv/mutants/prove_equivalent.sh $*
	@test "$$(cut -d' ' -f2 $(MUTANT_BUILD)/results/equivalent-$*)" = proved

# Each test runs on an unchanged copy first, and its rows start when it is done
$(MUTANT_BASE_RESULTS): $(MUTANT_BUILD)/results/base-%:
	@MUTANT_MAKE_FLAGS='$(MUTANT_MAKE_FLAGS) $(MUTANT_MAKE_FLAGS_$*)' dv/mutants/run.sh base $* > /dev/null
	@cat $@

define MUTANT_ROW_RULE
$(MUTANT_BUILD)/results/$(1): $(MUTANT_BUILD)/results/base-$(2)
	@MUTANT_MAKE_FLAGS='$(MUTANT_MAKE_FLAGS) $(MUTANT_MAKE_FLAGS_$(2))' dv/mutants/run.sh $(1) > /dev/null
	@cat $$@
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call MUTANT_ROW_RULE,$(firstword $(subst :, ,$(row))),$(lastword $(subst :, ,$(row))))))

mutants:
	@test -n "$(MUTANT_ROWS)" || { echo "mutants: no rows in $(MUTANT_TABLE)"; exit 1; }
	@rm -rf $(MUTANT_BUILD)/results
	@start=$$(date +%s); \
	$(MUTANT_MAKE) -k $(MUTANT_JOB_FLAGS) $(MUTANT_EQUIVALENT_RESULTS) $(MUTANT_BASE_RESULTS) $(MUTANT_RESULTS) \
	  || true; \
	echo "mutant runs took $$(($$(date +%s) - start)) s with $(or $(MUTANT_JOBS),shared) jobs"
	@python3 dv/mutants/summary.py --base $(MUTANT_BASE_RESULTS) --rows $(MUTANT_RESULTS) \
	  --equivalent $(MUTANT_EQUIVALENT_RESULTS)

# One small-build top-level case as a test of its own, for rows that name it.
# The result file is checked as well, because test-top passes a case that is
# missing, runs in no small build or is a known failure.
test-top-small-%:
	@test -f dv/tests/cases/$*.py || { echo "no top-level case $*"; exit 1; }
	@$(MAKE) --no-print-directory test-top-small TOP_CASES=$*
	@test "$$(cat build/tests/small/$*/result 2>/dev/null)" = pass

# One small-build classifier case as a test of its own, for rows that name it,
# from the cases of the classifier testbench or of its upset bench
test-classifier-small-%:
	@test -f dv/tests/cases/classifier/$*.py || test -f dv/tests/cases/classifier/upset/$*.py \
	  || { echo "no classifier case $*"; exit 1; }
	@rm -f build/classifier/tests/small/$*/result
	@$(MAKE) --no-print-directory build/classifier/tests/small/$*/result
	@test "$$(cat build/classifier/tests/small/$*/result 2>/dev/null)" = pass
