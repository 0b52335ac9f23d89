# I2C target unit test, run from the repository root in both builds

I2C_BUILD := build/i2c
I2C_SOURCES := dv/unit/i2c/bae_i2c_target_tb.vlt rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_sync.sv \
	rtl/bae_i2c_bus.sv rtl/bae_i2c_regs.sv rtl/bae_i2c_target.sv dv/tb/bae_i2c_master.sv \
	dv/unit/i2c/bae_i2c_target_tb.sv dv/unit/i2c/header_check.c
I2C_DEPENDENCIES := $(I2C_SOURCES) rtl/bae_assert.svh sw/bae_regs.h dv/unit/i2c/unit.mk
I2C_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ps/1ps --build-jobs 0 \
	--x-assign unique --x-initial unique +incdir+rtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_i2c_target_tb -CFLAGS -I$(CURDIR)/sw
I2C_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+3

.PHONY: unit-i2c
unit-i2c: $(I2C_BUILD)/large/Vbae_i2c_target_tb $(I2C_BUILD)/small/Vbae_i2c_target_tb
	$(I2C_BUILD)/large/Vbae_i2c_target_tb $(I2C_RUN_FLAGS)
	$(I2C_BUILD)/small/Vbae_i2c_target_tb $(I2C_RUN_FLAGS)

$(I2C_BUILD)/large/Vbae_i2c_target_tb: $(I2C_DEPENDENCIES)
	@mkdir -p $(@D)
	verilator $(I2C_VERILATOR_FLAGS) --Mdir $(@D) $(I2C_SOURCES)

$(I2C_BUILD)/small/Vbae_i2c_target_tb: $(I2C_DEPENDENCIES)
	@mkdir -p $(@D)
	verilator $(I2C_VERILATOR_FLAGS) +define+BAE_SMALL -CFLAGS -DBAE_SMALL --Mdir $(@D) \
		$(I2C_SOURCES)
