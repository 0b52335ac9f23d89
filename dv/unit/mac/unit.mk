# MAC array unit test, large and small builds

MAC_SOURCES := rtl/bae_pkg.sv rtl/bae_tmr_copy.sv rtl/bae_tmr_reg.sv rtl/bae_clock_gate.sv rtl/bae_gated_group.sv rtl/bae_adder_tree.sv rtl/bae_mac_row.sv \
	rtl/bae_conv_layer.sv rtl/bae_dense_layer.sv rtl/bae_mac_array.sv dv/unit/mac/bae_mac_tb.vlt \
	dv/unit/mac/bae_mac_tb.sv
MAC_FLAGS = --binary --assert -Irtl +define+BAE_ASSERTIONS_ON \
	--top-module bae_mac_tb --x-assign unique --x-initial unique --timescale 1ns/1ps \
	$(SIM_COVERAGE_FLAGS)
MAC_DEFINES_large :=
MAC_DEFINES_small := +define+BAE_SMALL

$(foreach build,large small,$(eval $(call TB_BUILD_RULE,build/unit/mac/$(build),Vbae_mac_tb,\
	$(MAC_FLAGS) $(MAC_DEFINES_$(build)) $(MAC_SOURCES),\
	$(MAC_SOURCES) rtl/bae_assert.svh dv/unit/mac/unit.mk)))

$(foreach build,large small,$(foreach seed,1 2,$(eval $(call UNIT_RUN_RULE,mac,$(build),seed$(seed),\
	build/unit/mac/$(build)/Vbae_mac_tb,+verilator+rand+reset+2 +seed=$(seed)))))
