+incdir+rtl
rtl/bae_pkg.sv
rtl/bae_classifier_pkg.sv
rtl/bae_tmr_copy.sv
rtl/bae_tmr_reg.sv
rtl/bae_vote_cell.sv
rtl/bae_reset_sync.sv
rtl/bae_clock_gate.sv
rtl/bae_sync.sv
rtl/bae_i2c_bus.sv
rtl/bae_link_receiver.sv
rtl/bae_decision_sequencer.sv
rtl/bae_weight_copy.sv
rtl/bae_weight_segment.sv
rtl/bae_store_access.sv
rtl/bae_group_gate.sv
rtl/bae_store_banks.sv
rtl/bae_tree_store.sv
rtl/bae_tree_evaluator.sv
rtl/bae_score_unit.sv
rtl/bae_classifier_regs.sv
rtl/bae_classifier.sv
