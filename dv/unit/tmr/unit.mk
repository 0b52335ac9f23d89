# Triplicated register unit test, plain and clocked on change. The register
# does not depend on the build.

TMR_SOURCES := rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
	dv/unit/tmr/bae_tmr_reg_tb.sv

# The testbench flips bits of the copies, which Verilator reports as a second
# driver of those flops.
TMR_FLAGS = --binary --assert -Wno-MULTIDRIVEN --timescale 1ns/100ps \
	--x-assign unique --x-initial unique +incdir+rtl \
	--top-module bae_tmr_reg_tb $(SIM_COVERAGE_FLAGS)

$(eval $(call TB_BUILD_RULE,build/unit/tmr/large,Vbae_tmr_reg_tb,$(TMR_FLAGS) $(TMR_SOURCES),\
	$(TMR_SOURCES) dv/unit/tmr/unit.mk))

$(eval $(call UNIT_RUN_RULE,tmr,large,seed5,build/unit/tmr/large/Vbae_tmr_reg_tb,\
	+verilator+rand+reset+2 +verilator+seed+5))
