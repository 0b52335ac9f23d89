# Input capture unit test, large and small builds

BUILD_DIR ?= build
VERILATOR ?= verilator
CAPTURE_BUILD_DIR := $(BUILD_DIR)/capture
CAPTURE_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
	rtl/bae_lane_rx.sv rtl/bae_input_capture.sv dv/unit/capture/bae_capture_tb_pkg.sv \
	dv/unit/capture/bae_capture_tb.sv
# The testbench flips copies of the stage controls, which Verilator reports as
# a second driver of those flops.
CAPTURE_VERILATOR_FLAGS := --binary --timing --assert -Wno-MULTIDRIVEN -Irtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_capture_tb --x-assign unique --x-initial unique --timescale 1ns/1ps \
	--build-jobs 0
CAPTURE_RUN_FLAGS := +verilator+rand+reset+2

.PHONY: unit-capture
unit-capture: $(CAPTURE_BUILD_DIR)/large/Vbae_capture_tb $(CAPTURE_BUILD_DIR)/small/Vbae_capture_tb
	$(CAPTURE_BUILD_DIR)/large/Vbae_capture_tb $(CAPTURE_RUN_FLAGS) +seed=1
	$(CAPTURE_BUILD_DIR)/large/Vbae_capture_tb $(CAPTURE_RUN_FLAGS) +seed=2
	$(CAPTURE_BUILD_DIR)/small/Vbae_capture_tb $(CAPTURE_RUN_FLAGS) +seed=1
	$(CAPTURE_BUILD_DIR)/small/Vbae_capture_tb $(CAPTURE_RUN_FLAGS) +seed=2

$(CAPTURE_BUILD_DIR)/large/Vbae_capture_tb: $(CAPTURE_SOURCES) rtl/bae_assert.svh dv/unit/capture/unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(CAPTURE_VERILATOR_FLAGS) --Mdir $(@D) $(CAPTURE_SOURCES)

$(CAPTURE_BUILD_DIR)/small/Vbae_capture_tb: $(CAPTURE_SOURCES) rtl/bae_assert.svh dv/unit/capture/unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(CAPTURE_VERILATOR_FLAGS) +define+BAE_SMALL --Mdir $(@D) $(CAPTURE_SOURCES)
