# Tree evaluator unit test, run from the repository root in both builds

TREE_EVALUATOR_SOURCES := rtl/bae_pkg.sv rtl/bae_classifier_pkg.sv rtl/bae_clock_gate.sv \
	rtl/bae_tree_evaluator.sv dv/unit/tree_evaluator/bae_tree_evaluator_tb.sv

TREE_EVALUATOR_FLAGS = --binary --assert --x-assign unique --x-initial unique \
	+define+BAE_ASSERTIONS_ON +incdir+rtl --top-module bae_tree_evaluator_tb $(SIM_COVERAGE_FLAGS)
TREE_EVALUATOR_DEFINES_large :=
TREE_EVALUATOR_DEFINES_small := +define+BAE_SMALL

TREE_EVALUATOR_BINARY := Vbae_tree_evaluator_tb

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/tree_evaluator/$(build),$(TREE_EVALUATOR_BINARY),\
	$(TREE_EVALUATOR_FLAGS) $(TREE_EVALUATOR_DEFINES_$(build)) $(TREE_EVALUATOR_SOURCES),\
	$(TREE_EVALUATOR_SOURCES) rtl/bae_assert.svh dv/unit/tree_evaluator/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,tree_evaluator,$(build),seed5,build/unit/tree_evaluator/$(build)/$(TREE_EVALUATOR_BINARY),\
	+verilator+rand+reset+2 +verilator+seed+5)))
