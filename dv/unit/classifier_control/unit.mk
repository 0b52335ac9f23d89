# Classifier receiver and sequencer unit test, run from the repository root in both builds

CLASSIFIER_CONTROL_SOURCES := rtl/bae_pkg.sv rtl/bae_classifier_pkg.sv rtl/bae_tmr_copy.sv \
	rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv rtl/bae_link_receiver.sv \
	rtl/bae_decision_sequencer.sv rtl/bae_tree_evaluator.sv rtl/bae_score_unit.sv \
	dv/unit/classifier_control/bae_classifier_control_tb.sv

# The testbench deposits states into the TMR copies, which Verilator reports
# as a second driver of those flops.
CLASSIFIER_CONTROL_FLAGS = --binary --assert -Wno-MULTIDRIVEN \
	--x-assign unique --x-initial unique +define+BAE_ASSERTIONS_ON +incdir+rtl \
	--top-module bae_classifier_control_tb $(SIM_COVERAGE_FLAGS)
CLASSIFIER_CONTROL_DEFINES_large :=
CLASSIFIER_CONTROL_DEFINES_small := +define+BAE_SMALL

CLASSIFIER_CONTROL_BINARY := Vbae_classifier_control_tb

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/classifier_control/$(build),$(CLASSIFIER_CONTROL_BINARY),\
	$(CLASSIFIER_CONTROL_FLAGS) $(CLASSIFIER_CONTROL_DEFINES_$(build)) $(CLASSIFIER_CONTROL_SOURCES),\
	$(CLASSIFIER_CONTROL_SOURCES) rtl/bae_assert.svh dv/unit/classifier_control/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,classifier_control,$(build),seed3,build/unit/classifier_control/$(build)/$(CLASSIFIER_CONTROL_BINARY),\
	+verilator+rand+reset+2 +verilator+seed+3)))
