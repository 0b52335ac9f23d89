# Fast-command decoder unit test, run from the repository root

FCMD_BUILD := build/fcmd

FCMD_SOURCES := \
	dv/unit/fcmd/bae_fcmd_tb.vlt \
	rtl/bae_pkg.sv \
	rtl/bae_tmr_copy.sv \
	rtl/bae_tmr_reg.sv \
	rtl/bae_vote_cell.sv \
	rtl/bae_reset_sync.sv \
	rtl/bae_fcmd_decoder.sv \
	dv/tb/bae_fcmd_source.sv \
	dv/unit/fcmd/bae_fcmd_tb.sv

FCMD_VERILATOR_FLAGS := \
	--binary \
	--timing \
	--assert \
	--timescale 1ns/1ps \
	--x-initial unique \
	--x-assign unique \
	+define+BAE_ASSERTIONS_ON \
	+incdir+rtl \
	--top-module bae_fcmd_tb \
	--Mdir $(FCMD_BUILD)/obj \
	-o bae_fcmd_tb

.PHONY: unit-fcmd
unit-fcmd:
	mkdir -p $(FCMD_BUILD)
	verilator $(FCMD_VERILATOR_FLAGS) $(FCMD_SOURCES)
	$(FCMD_BUILD)/obj/bae_fcmd_tb +verilator+rand+reset+2 +verilator+seed+7
