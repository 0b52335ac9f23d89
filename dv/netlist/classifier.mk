# Gate-level runs of the trigger classifier on the netlists of make synth-classifier
NETLIST_CLASSIFIER_BUILDS ?= small large
NETLIST_CLASSIFIER_UPSET_CASE := random_mix_upsets
NETLIST_CLASSIFIER_X_CASE := random_mix

# Another netlist can be named with NETLIST_CLASSIFIER_small=... or
# NETLIST_CLASSIFIER_large=...
NETLIST_CLASSIFIER_small ?= $(BUILD_DIR)/synth-classifier-small/results/ihp-sg13g2/bae_classifier_small/base/1_2_yosys.v
NETLIST_CLASSIFIER_large ?= $(BUILD_DIR)/synth-classifier-large/results/ihp-sg13g2/bae_classifier_large/base/1_2_yosys.v

# Both cases replay a passing RTL run of the classifier bench on the netlist
# in Icarus, on the PDK's cell models, from X
netlist_classifier_run = build/classifier/netlist-$(1)/$(2)/result
NETLIST_CLASSIFIER_RESULTS = $(foreach build,$(NETLIST_CLASSIFIER_BUILDS),\
  $(call netlist_classifier_run,$(build),$(NETLIST_CLASSIFIER_UPSET_CASE)) \
  $(call netlist_classifier_run,$(build),$(NETLIST_CLASSIFIER_X_CASE)))

.PHONY: netlist-classifier

netlist-test: netlist-classifier

netlist-classifier: $(NETLIST_CLASSIFIER_RESULTS)
	@$(call netlist_summary,$^)

build/classifier/netlist-%/netlist.v: $$(NETLIST_CLASSIFIER_$$*)
	@mkdir -p $(@D)
	cp $< $@

# Copy list, checked against the RTL's
build/classifier/netlist-%/bae_upset_targets.svh: build/classifier/netlist-%/netlist.v dv/netlist/bae_netlist.py \
    dv/tb/bae_upset_targets.py rtl/bae_classifier_%.f $(wildcard rtl/*.sv)
	set -o pipefail; $(PYTHON) dv/netlist/bae_netlist.py $< --top bae_classifier --file-list rtl/bae_classifier_$*.f \
	  --verilator $(VERILATOR) --icarus-targets $@ | tee $(@D)/copies.txt

build/classifier/netlist-%/bae_classifier_netlist_tb.vvp: build/classifier/netlist-%/netlist.v \
    build/classifier/netlist-%/bae_upset_targets.svh dv/netlist/bae_classifier_netlist_tb.sv dv/netlist/bae_upset_replay.svh
	@test -d "$(NETLIST_CELLS)" || { echo "no cell models; is PDK_ROOT set?"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -o $@ -s bae_classifier_netlist_tb -I $(@D) -I dv/netlist \
	  dv/netlist/bae_classifier_netlist_tb.sv $< $(NETLIST_CELLS)/sg13g2_udp.v $(NETLIST_CELLS)/sg13g2_stdcell.v > $(@D)/build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(@D)/build.log | tail -n 40; exit 1; }

# Upset case: the flips of the RTL run's log, checked by the model with the same log
build/classifier/netlist-%/$(NETLIST_CLASSIFIER_UPSET_CASE)/result: build/classifier/netlist-%/bae_classifier_netlist_tb.vvp \
    build/classifier/tests/%/$(NETLIST_CLASSIFIER_UPSET_CASE)/result FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/trace.txt
	@rtl=build/classifier/tests/$*/$(NETLIST_CLASSIFIER_UPSET_CASE); start=$$(date +%s); \
	if [ "$$(cat $$rtl/result)" = pass ] \
	  && $(VVP) -n $< +rtl_trace=$$rtl/trace.txt +scenario=$$rtl/scenario.txt +upsets=$$rtl/upsets.txt \
	     +trace=$(@D)/trace.txt > $(@D)/sim.log 2>&1 \
	  && $(PYTHON) $(UPSET_CHECK) $$rtl/scenario.txt $(@D)/trace.txt --upsets $$rtl/upsets.txt > $(@D)/model.log 2>&1; \
	then echo pass > $@; echo "pass  netlist classifier $* $(NETLIST_CLASSIFIER_UPSET_CASE) ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  netlist classifier $* $(NETLIST_CLASSIFIER_UPSET_CASE)  (logs in $(@D))"; fi
	@grep -h "^upset replay\|^bae_classifier_netlist_tb" $(@D)/sim.log || true
	@tail -n 3 $(@D)/model.log || true

# Start from X: a case without flips, every output known from the first
# cycle of reset on, then the model
build/classifier/netlist-%/$(NETLIST_CLASSIFIER_X_CASE)/result: build/classifier/netlist-%/bae_classifier_netlist_tb.vvp \
    build/classifier/tests/%/$(NETLIST_CLASSIFIER_X_CASE)/result FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/trace.txt
	@rtl=build/classifier/tests/$*/$(NETLIST_CLASSIFIER_X_CASE); start=$$(date +%s); \
	if [ "$$(cat $$rtl/result)" = pass ] \
	  && $(VVP) -n $< +rtl_trace=$$rtl/trace.txt +scenario=$$rtl/scenario.txt +trace=$(@D)/trace.txt \
	     > $(@D)/sim.log 2>&1 \
	  && $(PYTHON) $(CLS_MODEL) $$rtl/scenario.txt $(@D)/trace.txt > $(@D)/model.log 2>&1; \
	then echo pass > $@; echo "pass  netlist classifier $* $(NETLIST_CLASSIFIER_X_CASE) ($$(($$(date +%s) - start)) s)"; \
	else echo fail > $@; echo "FAIL  netlist classifier $* $(NETLIST_CLASSIFIER_X_CASE)  (logs in $(@D))"; fi
	@grep -h "^bae_classifier_netlist_tb" $(@D)/sim.log || true
	@tail -n 3 $(@D)/model.log || true

.PRECIOUS: build/classifier/netlist-%/netlist.v build/classifier/netlist-%/bae_upset_targets.svh \
  build/classifier/netlist-%/bae_classifier_netlist_tb.vvp
