// Trigger classifier top level. The link receiver takes the autoencoder's
// word stream, the decision sequencer carries one token per frame to its
// decision, and the tree evaluator and score unit score every complete frame
// with the tree bank named by its header. The register file loads the banks
// and counts decisions on its own I2C address.
module bae_classifier
  import bae_classifier_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Link tap
    input  bae_pkg::bae_link_word_t       link_word_i,
    input  logic                          link_sof_i,
    input  logic                          link_valid_i,
    // Decision
    output bae_decision_t                 decision_o,
    // I2C
    input  logic                          scl_i,
    input  logic                          sda_i,
    output logic                          sda_oe_o,
    input  logic                    [6:0] i2c_address_i
);

  // Reset
  logic rst_n;

  bae_reset_sync u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .rst_no (rst_n)
  );

  // Unit interconnect
  bae_frame_end_t                     frame_end;
  bae_frame_data_t                    frame_data;
  bae_receiving_t                     receiving;
  logic                               stray;
  bae_stage_t                         stage;
  bae_token_t                         token;
  logic                               latest_bank;
  logic                   [BANKS-1:0] bank_in_use;
  bae_tree_bank_t         [BANKS-1:0] bank;
  bae_leaf_t              [TREES-1:0] leaf;
  bae_tree_write_t                    tree_write;
  logic                               read_bank;
  bae_tree_item_t                     read_item;
  logic                   [      7:0] read_data;
  bae_classifier_config_t             config_q;
  bae_classifier_status_t             status;
  bae_classifier_events_t             events;
  logic                               receiver_upset;
  logic                               sequencer_upset;
  logic                               store_upset;
  logic                               regs_upset;

  bae_link_receiver u_link_receiver (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .link_word_i (link_word_i),
      .link_sof_i  (link_sof_i),
      .link_valid_i(link_valid_i),
      .frame_end_o (frame_end),
      .frame_data_o(frame_data),
      .receiving_o (receiving),
      .stray_o     (stray),
      .upset_o     (receiver_upset)
  );

  bae_decision_sequencer u_decision_sequencer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .frame_end_i  (frame_end),
      .crc_ok_i     (frame_data.crc_ok),
      .receiving_i  (receiving),
      .stage_o      (stage),
      .token_o      (token),
      .latest_bank_o(latest_bank),
      .bank_in_use_o(bank_in_use),
      .upset_o      (sequencer_upset)
  );

  bae_tree_store u_tree_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .tree_write_i(tree_write),
      .read_bank_i (read_bank),
      .read_item_i (read_item),
      .read_data_o (read_data),
      .bank_o      (bank),
      .upset_o     (store_upset)
  );

  bae_tree_evaluator u_tree_evaluator (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .stage_i  (stage),
      .feature_i(frame_data.feature),
      .bank_i   (bank),
      .leaf_o   (leaf)
  );

  bae_score_unit u_score_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .stage_i         (stage),
      .leaf_i          (leaf),
      .counter_i       (frame_data.counter),
      .lane_error_i    (frame_data.lane_error),
      .bank_i          (bank),
      .trigger_enable_i(config_q.trigger_enable),
      .token_i         (token),
      .decision_o      (decision_o)
  );

  // Status and events for the register file
  always_comb begin
    status             = '0;
    status.latest_bank = latest_bank;
    status.bank_in_use = bank_in_use;

    events             = '0;
    events.decided     = decision_o.valid;
    events.trigger     = decision_o.trigger;
    events.error_frame = decision_o.error;
    events.sync_error  = token.valid && token.sync_error;
    events.crc_error   = token.valid && token.crc_error;
    events.cut         = token.valid && token.cut;
    events.stray       = stray;
    events.upset       = receiver_upset || sequencer_upset || store_upset || regs_upset;
  end

  bae_classifier_regs u_classifier_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .scl_i       (scl_i),
      .sda_i       (sda_i),
      .sda_oe_o    (sda_oe_o),
      .address_i   (i2c_address_i),
      .status_i    (status),
      .events_i    (events),
      .tree_write_o(tree_write),
      .read_bank_o (read_bank),
      .read_item_o (read_item),
      .read_data_i (read_data),
      .config_o    (config_q),
      .upset_o     (regs_upset)
  );

endmodule
