+define+BAE_SMALL
+incdir+rtl
rtl/bae_pkg.sv
rtl/bae_tmr_copy.sv
rtl/bae_tmr_reg.sv
rtl/bae_vote_cell.sv
rtl/bae_reset_sync.sv
rtl/bae_clock_gate.sv
rtl/bae_gated_group.sv
rtl/bae_adder_tree.sv
rtl/bae_mac_row.sv
rtl/bae_sync.sv
rtl/bae_lane_rx.sv
rtl/bae_input_capture.sv
rtl/bae_sequencer.sv
rtl/bae_weight_copy.sv
rtl/bae_weight_segment.sv
rtl/bae_store_access.sv
rtl/bae_group_gate.sv
rtl/bae_store_banks.sv
rtl/bae_weight_store.sv
rtl/bae_conv_layer.sv
rtl/bae_dense_layer.sv
rtl/bae_mac_array.sv
rtl/bae_framer.sv
rtl/bae_fcmd_decoder.sv
rtl/bae_i2c_bus.sv
rtl/bae_i2c_regs.sv
rtl/bae_i2c_target.sv
rtl/bae_top.sv
