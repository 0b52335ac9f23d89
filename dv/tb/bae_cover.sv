// Test-plan cover points of the block, bound into bae_top
module bae_cover
  import bae_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             cfg_rst_ni,
    input logic                             core_rst_ni,
    input logic [LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    input logic                             scl_i,
    input logic                             sda_i,
    input logic                             link_sof_i,
    input logic                             link_valid_i,
    input bae_fcmd_t                        fcmd_i,
    input logic                             fcmd_locked_i,
    input logic                             fcmd_invalid_i,
    input bae_config_t                      config_i,
    input bae_seq_t                         seq_i,
    input bae_lane_status_t [LANES-1:0]     lane_status_i,
    input logic [LANES-1:0]                 deskew_i,
    input bae_bank_t [1:0]                  bank_i,
    input bae_act_t [CHANNELS-1:0]          operand_i,
    input logic                             frame_lane_error_i,
    input bae_item_write_t                  item_write_i,
    input logic                             swap_request_i,
    input logic                             active_bank_i,
    input logic                             swap_pending_i,
    input logic [1:0]                       bank_in_use_i,
    input logic [LANES-1:0]                 lane_error_i,
    input logic                             rephase_i,
    input logic                             seq_upset_i,
    input logic                             store_upset_i,
    input logic [2:0]                       cfg_stage1_i,
    input logic [2:0]                       cfg_stage2_i,
    input logic [2:0]                       core_stage1_i,
    input logic [2:0]                       core_stage2_i
);

  localparam int unsigned SINCE_W = 8;
  localparam logic [SAMPLE_W-1:0] STEADY_SAMPLE = 12'hA28;
  localparam int unsigned DATA_SETUP_CYCLES = 4;
  localparam int unsigned HOLD_SKEW_CYCLES = 3;

  // History
  logic run_q = 1'b0;
  logic rst_q = 1'b0;
  logic core_q = 1'b0;
  logic reset_cmd_q = 1'b0;
  logic locked_q = 1'b0;
  logic active_bank_q = 1'b0;
  logic link_valid_q = 1'b0;
  logic scl_q = 1'b1;
  logic sda_q = 1'b1;
  logic [LANES-1:0] lane_locked_q = '0;
  logic [LANES-1:0] deskew_q = '0;
  logic [SINCE_W-1:0] since_rst = '1;
  logic [SINCE_W-1:0] since_core = '1;
  logic [SINCE_W-1:0] fast_reset_cycles = '0;
  logic rst_in_traffic = 1'b0;
  logic fast_reset_in_traffic = 1'b0;
  logic [HOLD_SKEW_CYCLES:1] sda_changed_high = '0;
  logic [DATA_SETUP_CYCLES:1] sda_changed_low = '0;
  bae_item_addr_t load_next = '0;

  // This cycle
  logic fast_reset;
  logic i2c_start;
  logic sda_changed;
  logic conv_issue;
  bae_record_t conv_record;
  logic steady_frame;
  logic steady_unsaturated;
  logic [LANES-1:0] lane_live;
  logic lanes_apart;
  logic lane_disabled;
  logic reset_copies_differ;

  assign fast_reset = !core_rst_ni && cfg_rst_ni;
  assign i2c_start = scl_i && scl_q && sda_q && !sda_i;
  assign sda_changed = sda_i != sda_q;

  // A copy of a reset synchronizer stage that disagrees with the other two
  assign reset_copies_differ = !(cfg_stage1_i inside {3'b000, 3'b111})
                            || !(cfg_stage2_i inside {3'b000, 3'b111})
                            || !(core_stage1_i inside {3'b000, 3'b111})
                            || !(core_stage2_i inside {3'b000, 3'b111});

  // A frame enters the conv layer with the operands it keeps for eight cycles
  assign conv_record = stage_record(seq_i, CONV_ISSUE_START);
  assign conv_issue = conv_record.valid && stage_step(seq_i, CONV_ISSUE_START) == '0;

  // A frame of 0xA28 in every channel counts only with a calibration shift
  // that leaves some channel below full scale, so that it differs from a
  // full-scale frame
  always_comb begin
    steady_frame = 1'b1;
    steady_unsaturated = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      logic [SAMPLE_W-1:0] shifted;
      shifted = STEADY_SAMPLE >> bank_i[conv_record.bank].calib[c];
      if (shifted < SAMPLE_W'(8'hFF)) steady_unsaturated = 1'b1;
      if (operand_i[c] != ((shifted > SAMPLE_W'(8'hFF)) ? 8'hFF : shifted[ACT_W-1:0])) begin
        steady_frame = 1'b0;
      end
    end

    lane_disabled = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_live[l] = config_i.lane_enable[l] && lane_status_i[l].locked;
      if (!config_i.lane_enable[l]) lane_disabled = 1'b1;
    end

    lanes_apart = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int m = 0; m < LANES; m++) begin
        if (lane_live[l] && lane_live[m] && deskew_i[l] && !deskew_i[m]) lanes_apart = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    run_q <= seq_i.run;
    rst_q <= rst_ni;
    core_q <= core_rst_ni;
    reset_cmd_q <= fcmd_i.reset;
    locked_q <= fcmd_locked_i;
    active_bank_q <= active_bank_i;
    link_valid_q <= link_valid_i;
    scl_q <= scl_i;
    sda_q <= sda_i;
    deskew_q <= deskew_i;
    for (int l = 0; l < LANES; l++) lane_locked_q[l] <= lane_status_i[l].locked;

    since_rst <= !rst_ni ? '0 : (since_rst == '1) ? since_rst : since_rst + 1'b1;
    since_core <= !core_rst_ni ? '0 : (since_core == '1) ? since_core : since_core + 1'b1;
    fast_reset_cycles <= !fast_reset ? '0 :
        (fast_reset_cycles == '1) ? fast_reset_cycles : fast_reset_cycles + 1'b1;
    if (!rst_ni && rst_q) rst_in_traffic <= run_q;
    if (fast_reset && core_q) fast_reset_in_traffic <= run_q;

    // SDA changes at the pins, for the review cases of the bus
    sda_changed_high <= {sda_changed_high[HOLD_SKEW_CYCLES-1:1], sda_changed && scl_i && scl_q};
    sda_changed_low <= {sda_changed_low[DATA_SETUP_CYCLES-1:1], sda_changed && !scl_i};

    // Items written in order from 0, as in a whole-bank load
    if (!cfg_rst_ni) begin
      load_next <= '0;
    end else if (item_write_i.valid) begin
      load_next <= (item_write_i.item == load_next) ? load_next + 1'b1 :
          (item_write_i.item == '0) ? bae_item_addr_t'(1) : '0;
    end
  end

  // Corner cases of the test plan
  c_upset_capture_to_conv: cover property (@(posedge clk_i)
      seq_upset_i && seq_i.run && seq_i.phase == PHASE_W'(OPERAND_START % WORDS_PER_FRAME));
  c_upset_conv_to_dense: cover property (@(posedge clk_i)
      seq_upset_i && seq_i.run && seq_i.phase == PHASE_W'(CONV_RESULT_START % WORDS_PER_FRAME));
  c_upset_dense_to_framer: cover property (@(posedge clk_i)
      seq_upset_i && seq_i.run && seq_i.phase == PHASE_W'(FRAME_READY % WORDS_PER_FRAME));
  c_swap_request_mid_frame: cover property (@(posedge clk_i)
      swap_request_i && seq_i.run && seq_i.phase != '0);
  c_full_scale_frame: cover property (@(posedge clk_i)
      conv_issue && !frame_lane_error_i && operand_i == '1);
  c_zero_frame: cover property (@(posedge clk_i)
      conv_issue && !frame_lane_error_i && operand_i == '0);
  c_resync_in_traffic: cover property (@(posedge clk_i) fcmd_i.resync && run_q);

  // Resets in traffic and accesses in the first cycle after them. The bus is
  // watched from the cycle the internal reset releases, two after rst_ni rises.
  c_rst_ni_in_traffic: cover property (@(posedge clk_i) !rst_ni && rst_q && run_q);
  c_rst_ni_then_lane_word: cover property (@(posedge clk_i)
      rst_ni && since_rst == SINCE_W'(2) && rst_in_traffic && lane_word_i != '0);
  c_rst_ni_then_i2c: cover property (@(posedge clk_i)
      rst_ni && since_rst <= SINCE_W'(2) && rst_in_traffic && i2c_start);
  c_fast_reset_in_traffic: cover property (@(posedge clk_i) fast_reset && core_q && run_q);
  c_fast_reset_cuts_frame: cover property (@(posedge clk_i) fast_reset && link_valid_q);
  c_fast_reset_restarted: cover property (@(posedge clk_i)
      fast_reset && fast_reset_cycles == SINCE_W'(FAST_RESET_CYCLES));
  c_fast_reset_then_lane_word: cover property (@(posedge clk_i)
      core_rst_ni && since_core == '0 && fast_reset_in_traffic && lane_word_i != '0);
  c_fast_reset_then_i2c: cover property (@(posedge clk_i)
      core_rst_ni && since_core == '0 && fast_reset_in_traffic && i2c_start);

  // Fast commands
  c_fcmd_idle_lock: cover property (@(posedge clk_i) cfg_rst_ni && fcmd_locked_i && !locked_q);
  c_fcmd_reset: cover property (@(posedge clk_i) cfg_rst_ni && fcmd_i.reset && !reset_cmd_q);
  c_fcmd_resync: cover property (@(posedge clk_i) cfg_rst_ni && fcmd_i.resync);
  c_fcmd_frame_zero: cover property (@(posedge clk_i) cfg_rst_ni && fcmd_i.frame_zero);
  c_fcmd_invalid: cover property (@(posedge clk_i) cfg_rst_ni && fcmd_invalid_i);
  c_frame_zero_in_traffic: cover property (@(posedge clk_i) fcmd_i.frame_zero && seq_i.run);

  // Weight banks
  c_frame_on_bank0: cover property (@(posedge clk_i)
      seq_i.phase == '0 && seq_i.records[0].valid && !seq_i.records[0].bank);
  c_frame_on_bank1: cover property (@(posedge clk_i)
      seq_i.phase == '0 && seq_i.records[0].valid && seq_i.records[0].bank);
  c_both_banks_in_use: cover property (@(posedge clk_i) rst_ni && bank_in_use_i == 2'b11);
  c_swap_in_run: cover property (@(posedge clk_i) seq_i.run && active_bank_i != active_bank_q);
  c_swap_request_while_pending: cover property (@(posedge clk_i) swap_request_i && swap_pending_i);
  c_swap_waits_in_fast_reset: cover property (@(posedge clk_i) fast_reset && swap_pending_i);

  // Sequencer
  c_sequencer_acquire_to_run: cover property (@(posedge clk_i) core_rst_ni && seq_i.run && !run_q);

  // Lane states, one group per lane of the build
  `define BAE_COVER_LANE(l) \
    c_lane``l``_hunt: cover property (@(posedge clk_i) \
        core_rst_ni && since_core > SINCE_W'(4) && !lane_status_i[l].locked); \
    c_lane``l``_locked: cover property (@(posedge clk_i) \
        lane_status_i[l].locked && !lane_locked_q[l]); \
    c_lane``l``_lock_lost: cover property (@(posedge clk_i) \
        core_rst_ni && !lane_status_i[l].locked && lane_locked_q[l]); \
    c_lane``l``_deskew: cover property (@(posedge clk_i) seq_i.run && deskew_i[l]); \
    c_lane``l``_error: cover property (@(posedge clk_i) lane_error_i[l]); \
    c_lane``l``_disabled: cover property (@(posedge clk_i) seq_i.run && !config_i.lane_enable[l]);

  `BAE_COVER_LANE(0)
  if (LANES > 1) begin : g_lane1
    `BAE_COVER_LANE(1)
  end
  if (LANES > 2) begin : g_lane2
    `BAE_COVER_LANE(2)
  end

  `undef BAE_COVER_LANE

  // Cases of the design review
  if (LANES > 1) begin : g_review_r1
    c_review_r1_lanes_word_apart: cover property (@(posedge clk_i) seq_i.run && lanes_apart);
  end
  c_review_r2_back_to_back: cover property (@(posedge clk_i) link_sof_i && link_valid_q);
  c_review_r3_slip_drops_lock: cover property (@(posedge clk_i)
      cfg_rst_ni && !fcmd_locked_i && locked_q);
  c_review_r4_zero_hold: cover property (@(posedge clk_i) !scl_i && scl_q && sda_changed);
  c_review_r4_data_before_scl_fall: cover property (@(posedge clk_i)
      !scl_i && scl_q && sda_changed_high != '0 && !i2c_start);
  c_review_r5_bank_load: cover property (@(posedge clk_i)
      item_write_i.valid && item_write_i.item == bae_item_addr_t'(ITEMS - 1)
      && load_next == bae_item_addr_t'(ITEMS - 1));
  c_review_r6_disabled_lane_frame: cover property (@(posedge clk_i) conv_issue && lane_disabled);
  c_review_r7_rephase: cover property (@(posedge clk_i) rephase_i);
  c_review_r8_write_with_correction: cover property (@(posedge clk_i)
      item_write_i.valid && store_upset_i);
  c_review_s1_data_before_scl_rise: cover property (@(posedge clk_i)
      scl_i && !scl_q && sda_changed_low != '0);
  c_review_s2_steady_data: cover property (@(posedge clk_i)
      conv_issue && !frame_lane_error_i && steady_frame && steady_unsaturated);
  c_review_s3_rephase_clears_deskew: cover property (@(posedge clk_i) rephase_i && deskew_q != '0);
  c_review_s4_reset_copy_flip: cover property (@(posedge clk_i) rst_ni && reset_copies_differ);

endmodule

bind bae_top bae_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_rst_ni    (cfg_rst_n),
    .core_rst_ni   (core_rst_n),
    .lane_word_i   (lane_word_i),
    .scl_i         (scl_i),
    .sda_i         (sda_i),
    .link_sof_i    (link_sof_o),
    .link_valid_i  (link_valid_o),
    .fcmd_i        (fcmd),
    .fcmd_locked_i (fcmd_locked),
    .fcmd_invalid_i(fcmd_invalid),
    .config_i      (config_q),
    .seq_i         (seq),
    .lane_status_i (lane_status),
    .deskew_i      (deskew),
    .bank_i        (bank),
    .operand_i     (operand),
    .frame_lane_error_i(frame_lane_error),
    .item_write_i  (item_write),
    .swap_request_i(swap_request),
    .active_bank_i (active_bank),
    .swap_pending_i(swap_pending),
    .bank_in_use_i (bank_in_use),
    .lane_error_i  (lane_error),
    .rephase_i     (rephase),
    .seq_upset_i   (seq_upset),
    .store_upset_i (store_upset),
    .cfg_stage1_i  (u_cfg_reset.stage1_q),
    .cfg_stage2_i  (u_cfg_reset.stage2_q),
    .core_stage1_i (u_core_reset.stage1_q),
    .core_stage2_i (u_core_reset.stage2_q)
);
