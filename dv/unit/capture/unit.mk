# Input capture unit test, large and small builds

CAPTURE_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
	rtl/bae_lane_rx.sv rtl/bae_input_capture.sv dv/unit/capture/bae_capture_tb_pkg.sv \
	dv/unit/capture/bae_capture_tb.sv
# The testbench flips copies of the stage controls, which Verilator reports as
# a second driver of those flops.
CAPTURE_FLAGS = --binary --assert -Wno-MULTIDRIVEN -Irtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_capture_tb --x-assign unique --x-initial unique --timescale 1ns/1ps \
	$(SIM_COVERAGE_FLAGS)
CAPTURE_DEFINES_large :=
CAPTURE_DEFINES_small := +define+BAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/capture/$(build),Vbae_capture_tb,\
	$(CAPTURE_FLAGS) $(CAPTURE_DEFINES_$(build)) $(CAPTURE_SOURCES),\
	$(CAPTURE_SOURCES) rtl/bae_assert.svh dv/unit/capture/unit.mk)))

$(foreach build,large small,$(foreach seed,1 2,$(eval $(call UNIT_RUN_RULE,capture,$(build),seed$(seed),\
	build/unit/capture/$(build)/Vbae_capture_tb,+verilator+rand+reset+2 +seed=$(seed)))))
