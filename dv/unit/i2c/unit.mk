# I2C target unit test, run from the repository root in both builds

I2C_SOURCES := dv/unit/i2c/bae_i2c_target_tb.vlt rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv \
	rtl/bae_clock_gate.sv rtl/bae_sync.sv rtl/bae_i2c_bus.sv rtl/bae_i2c_regs.sv rtl/bae_i2c_target.sv \
	dv/tb/bae_i2c_master.sv dv/tb/bae_i2c_cover.sv dv/unit/i2c/bae_i2c_target_tb.sv \
	dv/unit/i2c/header_check.c
I2C_FLAGS = --binary --assert --timescale 1ps/1ps \
	--x-assign unique --x-initial unique +incdir+rtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_i2c_target_tb -CFLAGS -I$(CURDIR)/sw $(SIM_COVERAGE_FLAGS)
I2C_DEFINES_large :=
I2C_DEFINES_small := +define+BAE_SMALL -CFLAGS -DBAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/i2c/$(build),Vbae_i2c_target_tb,\
	$(I2C_FLAGS) $(I2C_DEFINES_$(build)) $(I2C_SOURCES),\
	$(I2C_SOURCES) rtl/bae_assert.svh sw/bae_regs.h dv/unit/i2c/unit.mk)))

$(foreach build,large small,$(eval $(call UNIT_RUN_RULE,i2c,$(build),seed3,\
	build/unit/i2c/$(build)/Vbae_i2c_target_tb,+verilator+rand+reset+2 +verilator+seed+3)))

# Spikes on the pins against the clock edges. The bus does not depend on the
# build, so the spike bench runs in the large one only.
I2C_SPIKE_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv \
	rtl/bae_sync.sv rtl/bae_i2c_bus.sv rtl/bae_i2c_regs.sv rtl/bae_i2c_target.sv \
	dv/tb/bae_i2c_master.sv dv/unit/i2c/bae_i2c_spike_tb.sv
I2C_SPIKE_FLAGS = --binary --assert --timescale 1ps/1ps --no-sched-zero-delay \
	--x-assign unique --x-initial unique +incdir+rtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_i2c_spike_tb $(SIM_COVERAGE_FLAGS)

$(eval $(call TB_BUILD_RULE,build/unit/i2c/large/spike_tb,Vbae_i2c_spike_tb,\
	$(I2C_SPIKE_FLAGS) $(I2C_SPIKE_SOURCES),\
	$(I2C_SPIKE_SOURCES) rtl/bae_assert.svh dv/unit/i2c/unit.mk))

$(eval $(call UNIT_RUN_RULE,i2c,large,spikes,build/unit/i2c/large/spike_tb/Vbae_i2c_spike_tb,\
	+verilator+rand+reset+2 +verilator+seed+5))
