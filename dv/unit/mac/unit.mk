# MAC array unit test, large and small builds

BUILD_DIR ?= build
VERILATOR ?= verilator
MAC_BUILD_JOBS ?= 0
MAC_BUILD_DIR := $(BUILD_DIR)/mac
MAC_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
	rtl/bae_conv_layer.sv rtl/bae_dense_layer.sv rtl/bae_mac_array.sv dv/unit/mac/bae_mac_tb.vlt \
	dv/unit/mac/bae_mac_tb.sv
MAC_VERILATOR_FLAGS := --binary --timing --assert -Irtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_mac_tb --x-assign unique --x-initial unique --timescale 1ns/1ps --build-jobs $(MAC_BUILD_JOBS)
MAC_RUN_FLAGS := +verilator+rand+reset+2

.PHONY: unit-mac
unit-mac: $(MAC_BUILD_DIR)/large/Vbae_mac_tb $(MAC_BUILD_DIR)/small/Vbae_mac_tb
	$(MAC_BUILD_DIR)/large/Vbae_mac_tb $(MAC_RUN_FLAGS) +seed=1
	$(MAC_BUILD_DIR)/large/Vbae_mac_tb $(MAC_RUN_FLAGS) +seed=2
	$(MAC_BUILD_DIR)/small/Vbae_mac_tb $(MAC_RUN_FLAGS) +seed=1
	$(MAC_BUILD_DIR)/small/Vbae_mac_tb $(MAC_RUN_FLAGS) +seed=2

$(MAC_BUILD_DIR)/large/Vbae_mac_tb: $(MAC_SOURCES) rtl/bae_assert.svh dv/unit/mac/unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(MAC_VERILATOR_FLAGS) --Mdir $(@D) $(MAC_SOURCES)

$(MAC_BUILD_DIR)/small/Vbae_mac_tb: $(MAC_SOURCES) rtl/bae_assert.svh dv/unit/mac/unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(MAC_VERILATOR_FLAGS) +define+BAE_SMALL --Mdir $(@D) $(MAC_SOURCES)
