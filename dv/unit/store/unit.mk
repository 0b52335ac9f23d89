# Weight store unit test, large and small builds

STORE_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
  rtl/bae_weight_copy.sv rtl/bae_weight_segment.sv rtl/bae_store_access.sv rtl/bae_group_gate.sv \
  rtl/bae_store_banks.sv rtl/bae_weight_store.sv dv/tb/bae_store_backdoor.sv \
  dv/tb/bae_store_cover.sv dv/tb/bae_store_model_pkg.sv \
  dv/unit/store/bae_store_tb.sv

# The backdoor writes the copies' flops, which Verilator reports as MULTIDRIVEN.
# A low unroll count keeps the large build's C++ near 30 MB instead of 120 MB.
STORE_FLAGS = --binary --assert +incdir+rtl +incdir+dv/tb +define+BAE_ASSERTIONS_ON \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module bae_store_tb \
  -Wno-MULTIDRIVEN --unroll-count 8 $(SIM_COVERAGE_FLAGS)
STORE_DEFINES_large :=
STORE_DEFINES_small := +define+BAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/store/$(build),bae_store_tb,\
  $(STORE_FLAGS) $(STORE_DEFINES_$(build)) $(STORE_SOURCES),\
  $(STORE_SOURCES) rtl/bae_assert.svh dv/tb/bae_store_bench.svh dv/tb/bae_store_backdoor_tasks.svh \
  dv/unit/store/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,store,$(build),seed7,\
  build/unit/store/$(build)/bae_store_tb,+verilator+seed+7 +verilator+rand+reset+2)))
