# Fast-command decoder unit test. The decoder does not depend on the build.

FCMD_SOURCES := \
	dv/unit/fcmd/bae_fcmd_tb.vlt \
	rtl/bae_pkg.sv \
	rtl/bae_tmr_copy.sv \
	rtl/bae_tmr_reg.sv \
	rtl/bae_clock_gate.sv \
	rtl/bae_vote_cell.sv \
	rtl/bae_reset_sync.sv \
	rtl/bae_fcmd_decoder.sv \
	dv/tb/bae_fcmd_source.sv \
	dv/unit/fcmd/bae_fcmd_tb.sv

FCMD_FLAGS = \
	--binary \
	--assert \
	--timescale 1ns/1ps \
	--x-initial unique \
	--x-assign unique \
	+define+BAE_ASSERTIONS_ON \
	+incdir+rtl \
	--top-module bae_fcmd_tb \
	$(SIM_COVERAGE_FLAGS)

$(eval $(call TB_BUILD_RULE,build/unit/fcmd/large,bae_fcmd_tb,$(FCMD_FLAGS) $(FCMD_SOURCES),\
	$(FCMD_SOURCES) rtl/bae_assert.svh dv/unit/fcmd/unit.mk))

$(eval $(call UNIT_RUN_RULE,fcmd,large,seed7,build/unit/fcmd/large/bae_fcmd_tb,\
	+verilator+rand+reset+2 +verilator+seed+7))
