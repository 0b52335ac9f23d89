// Baelo-AE top level. Lane words pass through input capture, the conv and
// dense layers of the MAC array and the output framer on a fixed schedule
// set by the layer sequencer. Configuration and weights sit in the register
// file and the weight store, which keep their state through a fast RESET.
module bae_top
  import bae_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Deserializer
    input  logic           [LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    // Fast commands
    input  logic                                        fcmd_i,
    // I2C
    input  logic                                        scl_i,
    input  logic                                        sda_i,
    output logic                                        sda_oe_o,
    input  logic           [      6:0]                  i2c_address_i,
    // Link serializer
    output bae_link_word_t                              link_word_o,
    output logic                                        link_sof_o,
    output logic                                        link_valid_o
);

  // Resets
  logic      cfg_rst_n;
  logic      core_rst_n;
  bae_fcmd_t fcmd;
  bae_fcmd_t fcmd_next;

  bae_reset_sync u_cfg_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .rst_no (cfg_rst_n)
  );

  bae_reset_sync u_core_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(fcmd.reset),
      .rst_no (core_rst_n)
  );

  // Unit interconnect
  bae_config_t                     config_q;
  // Stages take the next view, so only the RUN flag of this one is read
  /* verilator lint_off UNUSEDSIGNAL */
  bae_seq_t                        seq;
  /* verilator lint_on UNUSEDSIGNAL */
  bae_seq_t                        seq_next;
  bae_lane_status_t [   LANES-1:0] lane_status;
  logic             [   LANES-1:0] deskew;
  bae_bank_t        [         1:0] bank;
  bae_act_t         [CHANNELS-1:0] operand;
  logic                            frame_lane_error;
  bae_latent_t      [ LATENTS-1:0] latent;
  bae_item_write_t                 item_write;
  logic                            item_read_bank;
  bae_item_addr_t                  item_read_addr;
  bae_item_t                       item_read_data;
  logic                            swap_request;
  logic                            active_bank;
  logic                            swap_pending;
  logic             [         1:0] bank_in_use;
  logic                            fcmd_locked;
  bae_status_t                     status;
  bae_events_t                     events;
  logic             [   LANES-1:0] lane_error;
  logic             [   LANES-1:0] lane_loss;
  logic                            fcmd_invalid;
  logic                            rephase;
  logic                            capture_upset;
  logic                            seq_upset;
  logic                            store_upset;
  logic                            mac_upset;
  logic                            framer_upset;
  logic                            i2c_upset;
  logic                            fcmd_upset;

  bae_input_capture u_input_capture (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .lane_word_i       (lane_word_i),
      .config_i          (config_q),
      .seq_next_i        (seq_next),
      .deskew_i          (deskew),
      .calib_i           ({bank[1].calib, bank[0].calib}),
      .lane_status_o     (lane_status),
      .operand_o         (operand),
      .frame_lane_error_o(frame_lane_error),
      .lane_error_o      (lane_error),
      .lane_loss_o       (lane_loss),
      .upset_o           (capture_upset)
  );

  bae_sequencer u_sequencer (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .rst_cfg_ni    (cfg_rst_n),
      .lane_status_i (lane_status),
      .config_i      (config_q),
      .fcmd_i        (fcmd),
      .fcmd_next_i   (fcmd_next),
      .swap_request_i(swap_request),
      .seq_o         (seq),
      .seq_next_o    (seq_next),
      .deskew_o      (deskew),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending),
      .bank_in_use_o (bank_in_use),
      .rephase_o     (rephase),
      .upset_o       (seq_upset)
  );

  bae_weight_store u_weight_store (
      .clk_i           (clk_i),
      .rst_ni          (cfg_rst_n),
      .item_write_i    (item_write),
      .item_read_bank_i(item_read_bank),
      .item_read_addr_i(item_read_addr),
      .item_read_data_o(item_read_data),
      .bank_o          (bank),
      .upset_o         (store_upset)
  );

  bae_mac_array u_mac_array (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_n),
      .seq_next_i(seq_next),
      .operand_i (operand),
      .bank_i    (mac_banks(bank)),
      .latent_o  (latent),
      .upset_o   (mac_upset)
  );

  bae_framer u_framer (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .seq_next_i        (seq_next),
      .run_i             (seq.run),
      .latent_i          (latent),
      .frame_lane_error_i(frame_lane_error),
      .link_word_o       (link_word_o),
      .link_sof_o        (link_sof_o),
      .link_valid_o      (link_valid_o),
      .upset_o           (framer_upset)
  );

  bae_fcmd_decoder u_fcmd_decoder (
      .clk_i      (clk_i),
      .rst_ni     (cfg_rst_n),
      .fcmd_i     (fcmd_i),
      .fcmd_o     (fcmd),
      .fcmd_next_o(fcmd_next),
      .locked_o   (fcmd_locked),
      .invalid_o  (fcmd_invalid),
      .upset_o    (fcmd_upset)
  );

  // Status and events for the register file
  always_comb begin
    status             = '0;
    status.lane_locked = '0;
    // A lane reports its lock state of the next cycle, and a fast RESET
    // holds every lane in HUNT from the cycle after its pulse.
    for (int l = 0; l < LANES; l++) begin
      status.lane_locked[l] = lane_status[l].locked && !fcmd.reset;
    end
    status.lane_deskew = deskew;
    status.seq_run = seq.run;
    status.fcmd_locked = fcmd_locked;
    status.active_bank = active_bank;
    status.swap_pending = swap_pending;

    events = '0;
    events.lane_error = lane_error;
    events.lane_loss = lane_loss;
    events.fcmd_invalid = fcmd_invalid;
    events.rephase = rephase;
    events.upset = capture_upset | seq_upset | store_upset | mac_upset | framer_upset | i2c_upset |
        fcmd_upset;
  end

  bae_i2c_target u_i2c_target (
      .clk_i           (clk_i),
      .rst_ni          (cfg_rst_n),
      .core_rst_ni     (core_rst_n),
      .scl_i           (scl_i),
      .sda_i           (sda_i),
      .sda_oe_o        (sda_oe_o),
      .address_i       (i2c_address_i),
      .status_i        (status),
      .events_i        (events),
      .bank_in_use_i   (bank_in_use),
      .item_write_o    (item_write),
      .item_read_bank_o(item_read_bank),
      .item_read_addr_o(item_read_addr),
      .item_read_data_i(item_read_data),
      .config_o        (config_q),
      .swap_request_o  (swap_request),
      .upset_o         (i2c_upset)
  );

endmodule
