# Formal proofs and their simulation counterparts, run from the repository root
SBY ?= sby
VERILATOR ?= verilator
FORMAL_JOBS ?= $(shell nproc)
FORMAL_BUILD := build/formal
FORMAL_MAKE := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# Jobs of the runs, or the job slots of the calling make when empty
FORMAL_JOB_FLAGS = $(if $(FORMAL_JOBS),-j $(FORMAL_JOBS))

# Proofs, as <sby file>.<task>, one a line
FORMAL_PROOFS := \
  tmr_reg.copy0 \
  tmr_reg.copy1 \
  tmr_reg.copy2 \
  tmr_reg.gated_copy0 \
  tmr_reg.gated_copy1 \
  tmr_reg.gated_copy2 \
  tmr_reg.gate0 \
  tmr_reg.gate1 \
  tmr_reg.gate2 \
  sequencer_voter.small_copy0 \
  sequencer_voter.small_copy1 \
  sequencer_voter.small_copy2 \
  sequencer_voter.large_copy0 \
  sequencer_voter.large_copy1 \
  sequencer_voter.large_copy2 \
  store_voter.small_mask0 \
  store_voter.small_mask1 \
  store_voter.small_mask2 \
  store_voter.small_mask3 \
  store_voter.small_mask4 \
  store_voter.large_mask0 \
  store_voter.large_mask1 \
  store_voter.large_mask2 \
  store_voter.small_store \
  store_voter.large_store \
  recovery.small_prove \
  recovery.large_prove \
  recovery.small_cover \
  latency.frames \
  latency.lane \
  tree_voter.small_mask0 \
  tree_voter.small_mask1 \
  tree_voter.small_mask2 \
  tree_voter.small_mask3 \
  tree_voter.small_mask4 \
  tree_voter.small_mask5 \
  tree_voter.small_mask6 \
  tree_voter.small_mask7 \
  tree_voter.small_mask8 \
  tree_voter.small_mask9 \
  tree_voter.small_mask10 \
  tree_voter.small_mask11 \
  tree_voter.large_mask0 \
  tree_voter.large_mask1 \
  tree_voter.large_mask2 \
  tree_voter.large_mask3 \
  tree_voter.large_mask4 \
  tree_voter.large_mask5 \
  tree_voter.large_mask6 \
  tree_voter.large_mask7 \
  tree_voter.large_mask8 \
  tree_voter.large_mask9 \
  tree_voter.large_mask10 \
  tree_voter.large_mask11 \
  tree_voter.large_mask12 \
  tree_voter.large_mask13 \
  tree_voter.large_mask14 \
  tree_voter.large_mask15 \
  tree_voter.large_mask16 \
  tree_voter.large_mask17 \
  tree_voter.large_mask18 \
  tree_voter.large_mask19 \
  tree_voter.large_mask20 \
  tree_voter.large_mask21 \
  tree_voter.large_mask22 \
  tree_voter.large_mask23 \
  classifier_recovery.small_prove \
  classifier_recovery.large_prove \
  classifier_recovery.small_cover \
  classifier_latency.small_prove \
  classifier_latency.large_prove \
  classifier_latency.small_cover \
  latency.cover

# Simulation runs, as <harness>_<build>, one a line
FORMAL_SIMS := \
  tmr_reg_check_small \
  sequencer_miter_small \
  sequencer_miter_large \
  weight_store_miter_small \
  sequencer_recovery_small \
  sequencer_recovery_large \
  latency_check_small \
  tree_segment_small \
  classifier_recovery_small \
  classifier_latency_small

# Runs that take longest start first, so that they do not finish last. A name
# that is not in the lists above is ignored.
FORMAL_FIRST ?= latency.frames recovery.large_prove store_voter.large_store latency.cover sim_weight_store_miter_small \
  sim_latency_check_small sim_tree_segment_small sim_classifier_latency_small sim_classifier_recovery_small

FORMAL_PROOF_RESULTS := $(addprefix $(FORMAL_BUILD)/results/,$(FORMAL_PROOFS))
FORMAL_SIM_RESULTS := $(addprefix $(FORMAL_BUILD)/results/sim_,$(FORMAL_SIMS))
FORMAL_FIRST_RESULTS = $(filter $(addprefix $(FORMAL_BUILD)/results/,$(FORMAL_FIRST)),$(1)) \
  $(filter-out $(addprefix $(FORMAL_BUILD)/results/,$(FORMAL_FIRST)),$(1))

# Threads of one simulation build. The builds run beside the proofs, which
# already fill the machine.
FORMAL_SIM_THREADS ?= 1

# Optimization of the model's C++. Each simulation runs for about a second at most,
# so -O0 halves its cost, most of which is the build at -Os.
FORMAL_SIM_OPT ?= -O0

# The testbenches write into the design's copies, which Verilator reports as
# a second driver of those flops.
FORMAL_SIM_FLAGS := --binary --timing --assert -j $(FORMAL_SIM_THREADS) -Wno-fatal -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=$(FORMAL_SIM_OPT)
FORMAL_SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+11

# The recovery test scrambles state that the RTL's own invariants assume
# reachable, so it runs without them.
FORMAL_SIM_ASSERTIONS = $(if $(findstring recovery,$(1)),,+define+BAE_ASSERTIONS_ON)

# Names taken apart
FORMAL_TASK = $(patsubst .%,%,$(suffix $*))
# Each task gets a folder of its own, because sby keeps one status database
# per prefix and tasks of one file running side by side would share it
FORMAL_TASK_DIR = $(FORMAL_BUILD)/$(basename $*)-$(FORMAL_TASK)
FORMAL_WORK = $(FORMAL_TASK_DIR)/$(basename $*)_$(FORMAL_TASK)
FORMAL_SIM_NAME = $(patsubst %_small,%,$(patsubst %_large,%,$(1)))
FORMAL_BENCH = $(or $(FORMAL_SIM_BENCH_$(call FORMAL_SIM_NAME,$(1))),bae_$(call FORMAL_SIM_NAME,$(1)))

# Classifier runs read the classifier's file lists. A run may name a harness
# of another name, and defines and sources of its own.
FORMAL_SIM_LIST = rtl/bae_$(if $(filter classifier_% tree_%,$(1)),classifier_)$(lastword $(subst _, ,$(1))).f
FORMAL_SIM_BENCH_tree_segment := bae_weight_segment_miter
FORMAL_SIM_DEFINES_tree_segment := +define+BAE_TREE_STORE
FORMAL_SIM_SOURCES_classifier_recovery := formal/sim/bae_link_source.sv
FORMAL_SIM_SOURCES_classifier_latency := formal/sim/bae_link_source.sv

.PHONY: formal formal-proofs formal-sim $(FORMAL_PROOF_RESULTS) $(FORMAL_SIM_RESULTS)

# One proof. Only the status that sby writes into a fresh work directory
# counts, and anything but PASS is a failure.
$(FORMAL_PROOF_RESULTS): $(FORMAL_BUILD)/results/%:
	@mkdir -p $(@D)
	@rm -rf $@ $(FORMAL_TASK_DIR)
	@mkdir -p $(FORMAL_TASK_DIR)
	@start=$$(date +%s); \
	(cd formal && TMPDIR=/tmp $(SBY) -f --prefix $(abspath $(FORMAL_TASK_DIR))/$(basename $*) \
	  $(basename $*).sby $(FORMAL_TASK)) > $(FORMAL_WORK).log 2>&1; \
	status=$$(cut -d ' ' -f 1 $(FORMAL_WORK)/status 2>/dev/null); \
	seconds=$$(($$(date +%s) - start)); \
	if [ "$$status" = PASS ]; then echo pass > $@; echo "pass  $*  ($$seconds s)"; \
	else echo fail > $@; echo "FAIL  $*  ($${status:-no status} after $$seconds s, log in $(FORMAL_WORK))"; fi

# One simulation: build, run, and look for the closing PASS line
$(FORMAL_SIM_RESULTS): $(FORMAL_BUILD)/results/sim_%:
	@mkdir -p $(@D) $(FORMAL_BUILD)/sim/$*
	@rm -f $@
	@start=$$(date +%s); \
	if $(VERILATOR) $(FORMAL_SIM_FLAGS) $(call FORMAL_SIM_ASSERTIONS,$*) \
	     $(FORMAL_SIM_DEFINES_$(call FORMAL_SIM_NAME,$*)) \
	     -f $(call FORMAL_SIM_LIST,$*) --top-module $(call FORMAL_BENCH,$*)_tb \
	     --Mdir $(FORMAL_BUILD)/sim/$* formal/$(call FORMAL_BENCH,$*).sv \
	     $(FORMAL_SIM_SOURCES_$(call FORMAL_SIM_NAME,$*)) \
	     formal/sim/$(call FORMAL_BENCH,$*)_tb.sv > $(FORMAL_BUILD)/sim/$*/build.log 2>&1 \
	  && $(FORMAL_BUILD)/sim/$*/V$(call FORMAL_BENCH,$*)_tb $(FORMAL_SIM_RUN_FLAGS) \
	     > $(FORMAL_BUILD)/sim/$*/sim.log 2>&1 \
	  && grep -qx PASS $(FORMAL_BUILD)/sim/$*/sim.log; \
	then echo pass > $@; echo "pass  sim $*  ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  sim $*  (after $$(($$(date +%s) - start)) s, logs in $(FORMAL_BUILD)/sim/$*)"; fi

# Closing line over the given results
define FORMAL_SUMMARY
	passed=0; failed=0; \
	for result in $(1); do \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

# Parallel runs, then the closing line
define FORMAL_RUN
	@start=$$(date +%s); \
	$(FORMAL_MAKE) -k $(FORMAL_JOB_FLAGS) $(call FORMAL_FIRST_RESULTS,$(1)) || true; \
	echo "formal runs took $$(($$(date +%s) - start)) s with $(or $(FORMAL_JOBS),shared) jobs"
	@$(call FORMAL_SUMMARY,$(1))
endef

formal:
	$(call FORMAL_RUN,$(FORMAL_PROOF_RESULTS) $(FORMAL_SIM_RESULTS))

formal-proofs:
	$(call FORMAL_RUN,$(FORMAL_PROOF_RESULTS))

formal-sim:
	$(call FORMAL_RUN,$(FORMAL_SIM_RESULTS))
