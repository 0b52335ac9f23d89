# Classifier tree store unit test, large and small builds

TREE_STORE_SOURCES := rtl/bae_pkg.sv rtl/bae_classifier_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv \
  rtl/bae_clock_gate.sv rtl/bae_weight_copy.sv rtl/bae_weight_segment.sv rtl/bae_store_access.sv \
  rtl/bae_group_gate.sv rtl/bae_store_banks.sv rtl/bae_tree_store.sv \
  dv/classifier/tb/bae_tree_backdoor.sv dv/tb/bae_store_model_pkg.sv \
  dv/unit/tree_store/bae_tree_store_tb.sv

# The backdoor writes the copies' flops, which Verilator reports as
# MULTIDRIVEN. A low unroll count keeps the generated C++ small.
TREE_STORE_FLAGS = --binary --assert +incdir+rtl +incdir+dv/tb +define+BAE_ASSERTIONS_ON \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module bae_tree_store_tb \
  -Wno-MULTIDRIVEN --unroll-count 8 $(SIM_COVERAGE_FLAGS)
TREE_STORE_DEFINES_large :=
TREE_STORE_DEFINES_small := +define+BAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/tree_store/$(build),bae_tree_store_tb,\
  $(TREE_STORE_FLAGS) $(TREE_STORE_DEFINES_$(build)) $(TREE_STORE_SOURCES),\
  $(TREE_STORE_SOURCES) rtl/bae_assert.svh dv/tb/bae_store_bench.svh dv/unit/tree_store/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,tree_store,$(build),seed7,\
  build/unit/tree_store/$(build)/bae_tree_store_tb,+verilator+seed+7 +verilator+rand+reset+2)))
