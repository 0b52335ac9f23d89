# Weight store unit test, large and small builds

STORE_DIR := $(BUILD_DIR)/store
STORE_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
  rtl/bae_weight_copy.sv rtl/bae_weight_segment.sv rtl/bae_weight_store.sv dv/tb/bae_store_backdoor.sv \
  dv/unit/store/bae_store_tb.sv

# The backdoor writes the copies' flops, which Verilator reports as MULTIDRIVEN.
# A low unroll count keeps the large build's C++ near 30 MB instead of 120 MB.
STORE_FLAGS := --binary --timing --assert -j 0 +incdir+rtl +define+BAE_ASSERTIONS_ON \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module bae_store_tb \
  -Wno-MULTIDRIVEN --unroll-count 8
STORE_RUN_FLAGS := +verilator+seed+7 +verilator+rand+reset+2

.PHONY: unit-store

unit-store: $(STORE_DIR)/large/bae_store_tb $(STORE_DIR)/small/bae_store_tb
	$(STORE_DIR)/large/bae_store_tb $(STORE_RUN_FLAGS)
	$(STORE_DIR)/small/bae_store_tb $(STORE_RUN_FLAGS)

STORE_DEFINES_large :=
STORE_DEFINES_small := +define+BAE_SMALL

$(STORE_DIR)/%/bae_store_tb: $(STORE_SOURCES) dv/unit/store/unit.mk
	@mkdir -p $(@D)
	@echo "verilate store $*"
	@$(VERILATOR) $(STORE_FLAGS) $(STORE_DEFINES_$*) --Mdir $(@D) -o $(@F) $(STORE_SOURCES) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
