# Sequencer unit test, run from the repository root in both builds

VERILATOR ?= verilator
SEQUENCER_BUILD := build/sequencer
SEQUENCER_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_sequencer.sv \
	dv/unit/sequencer/bae_sequencer_tb.sv

# The testbench deposits states into the TMR copies, which Verilator reports
# as a second driver of those flops.
SEQUENCER_VERILATOR_FLAGS := --binary --timing --assert -j 0 -Wno-MULTIDRIVEN \
	--x-assign unique --x-initial unique +define+BAE_ASSERTIONS_ON +incdir+rtl \
	--top-module bae_sequencer_tb
SEQUENCER_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: unit-sequencer unit-sequencer-large unit-sequencer-small

unit-sequencer: unit-sequencer-large unit-sequencer-small

unit-sequencer-large:
	@mkdir -p $(SEQUENCER_BUILD)/large
	$(VERILATOR) $(SEQUENCER_VERILATOR_FLAGS) --Mdir $(SEQUENCER_BUILD)/large $(SEQUENCER_SOURCES)
	$(SEQUENCER_BUILD)/large/Vbae_sequencer_tb $(SEQUENCER_RUN_FLAGS)

unit-sequencer-small:
	@mkdir -p $(SEQUENCER_BUILD)/small
	$(VERILATOR) $(SEQUENCER_VERILATOR_FLAGS) +define+BAE_SMALL --Mdir $(SEQUENCER_BUILD)/small \
		$(SEQUENCER_SOURCES)
	$(SEQUENCER_BUILD)/small/Vbae_sequencer_tb $(SEQUENCER_RUN_FLAGS)
