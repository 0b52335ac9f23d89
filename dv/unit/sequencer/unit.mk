# Sequencer unit test, run from the repository root in both builds

SEQUENCER_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_sequencer.sv \
	dv/unit/sequencer/bae_sequencer_tb.sv

# The testbench deposits states into the TMR copies, which Verilator reports
# as a second driver of those flops.
SEQUENCER_FLAGS = --binary --assert -Wno-MULTIDRIVEN \
	--x-assign unique --x-initial unique +define+BAE_ASSERTIONS_ON +incdir+rtl \
	--top-module bae_sequencer_tb $(SIM_COVERAGE_FLAGS)
SEQUENCER_DEFINES_large :=
SEQUENCER_DEFINES_small := +define+BAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/sequencer/$(build),Vbae_sequencer_tb,\
	$(SEQUENCER_FLAGS) $(SEQUENCER_DEFINES_$(build)) $(SEQUENCER_SOURCES),\
	$(SEQUENCER_SOURCES) rtl/bae_assert.svh dv/unit/sequencer/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,sequencer,$(build),seed7,\
	build/unit/sequencer/$(build)/Vbae_sequencer_tb,+verilator+rand+reset+2 +verilator+seed+7)))
