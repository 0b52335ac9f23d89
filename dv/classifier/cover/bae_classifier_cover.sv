// Test-plan cover points of the trigger classifier, bound into bae_classifier
module bae_classifier_cover
  import bae_classifier_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         core_rst_ni,
    input logic                   [                2:0] stage1_i,
    input logic                   [                2:0] stage2_i,
    input logic                                         link_sof_i,
    input logic                                         link_valid_i,
    input logic                                         scl_i,
    input logic                                         sda_i,
    input bae_decision_t                                decision_i,
    input bae_token_t                                   token_i,
    input logic                                         stray_i,
    input bae_classifier_config_t                       config_i,
    input logic                                         latest_bank_i,
    input logic                   [                1:0] bank_in_use_i,
    input logic                   [REGISTER_ADDR_W-1:0] pointer_i,
    input logic                                         write_i,
    input logic                   [                7:0] write_data_i,
    input logic                                         write_accept_i,
    input logic                                         read_i,
    input bae_tree_write_t                              tree_write_i,
    input logic                                         receiver_upset_i,
    input logic                                         sequencer_upset_i,
    input logic                                         store_upset_i,
    input logic                                         bus_upset_i,
    input logic                                         regs_upset_i
);

  localparam logic [REGISTER_ADDR_W-1:0] WINDOW_SIZE = 16'h1000;
  localparam int unsigned SINCE_W = 4;
  localparam logic [SCORE_W-1:0] SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam logic [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};
  localparam int unsigned ENTRY_CYCLES = 2;

  // Frame tracker on the link tap
  logic                    in_frame = 1'b0;
  logic [WORD_INDEX_W-1:0] word = '0;
  logic                    start;
  logic                    cut_by_valid;
  logic                    cut_by_start;

  assign start = link_valid_i && link_sof_i;
  assign cut_by_valid = core_rst_ni && in_frame && !link_valid_i;
  assign cut_by_start = core_rst_ni && in_frame && start;

  always @(posedge clk_i) begin
    if (!core_rst_ni) begin
      in_frame <= 1'b0;
    end else if (start) begin
      in_frame <= 1'b1;
      word <= WORD_INDEX_W'(1);
    end else if (in_frame && link_valid_i) begin
      in_frame <= word != WORD_INDEX_W'(LAST_WORD);
      word <= word + 1'b1;
    end else begin
      in_frame <= 1'b0;
    end
  end

  // Decisions
  logic good;
  logic decided_q = 1'b0;
  logic bank_q = 1'b0;
  logic [COUNTER_W-1:0] counter_q = '0;

  assign good = decision_i.valid && !decision_i.error;

  always @(posedge clk_i) begin
    if (decision_i.valid) begin
      decided_q <= good;
      bank_q <= decision_i.bank;
      counter_q <= decision_i.counter;
    end
    if (!core_rst_ni) decided_q <= 1'b0;
  end

  // Counters as the events drive them, cleared with CLEAR_COUNTERS
  logic [7:0] frames_low = '0;
  logic [7:0] triggers_low = '0;
  logic       clear_counters;

  assign clear_counters = write_i && write_accept_i && pointer_i == ADDR_CLEAR
                       && write_data_i[CLEAR_COUNTERS];

  always @(posedge clk_i) begin
    if (!core_rst_ni || clear_counters) begin
      frames_low   <= '0;
      triggers_low <= '0;
    end else begin
      if (decision_i.valid) frames_low <= frames_low + 1'b1;
      if (decision_i.trigger) triggers_low <= triggers_low + 1'b1;
    end
  end

  // Resets: the first accepted link word is at the port two cycles after rst_ni
  // rises. A frame is in flight from its start to its decision.
  logic               rst_q = 1'b1;
  logic               in_flight;
  logic               in_traffic = 1'b0;
  logic [SINCE_W-1:0] since_rst = '1;
  logic [SINCE_W-1:0] since_start = '1;
  logic               scl_q = 1'b1;
  logic               sda_q = 1'b1;
  logic               i2c_start;

  assign i2c_start = scl_i && scl_q && sda_q && !sda_i;

  // rst_ni clears the internal reset at once, so in_flight does not look at it
  assign in_flight = since_start < SINCE_W'(START_TO_DECISION);

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    scl_q <= scl_i;
    sda_q <= sda_i;
    if (!rst_ni && rst_q) in_traffic <= in_flight;
    since_rst <= !rst_ni ? '0 : (since_rst == '1) ? since_rst : since_rst + 1'b1;
    since_start <= !rst_ni ? '1 : start ? '0 : (since_start == '1) ? since_start : since_start + 1'b1;
  end

  // Bank windows
  logic window0;
  logic window1;

  assign window0 = pointer_i >= ADDR_BANK0_BASE && pointer_i < ADDR_BANK0_BASE + WINDOW_SIZE;
  assign window1 = pointer_i >= ADDR_BANK1_BASE && pointer_i < ADDR_BANK1_BASE + WINDOW_SIZE;

  // Error kinds
  c_error_sync :
  cover property (@(posedge clk_i) decision_i.valid && token_i.sync_error);
  c_error_crc :
  cover property (@(posedge clk_i) decision_i.valid && token_i.crc_error);
  c_error_cut_by_valid :
  cover property (@(posedge clk_i) cut_by_valid);
  c_error_cut_by_start :
  cover property (@(posedge clk_i) cut_by_start);
  c_error_cut_decided :
  cover property (@(posedge clk_i) decision_i.valid && token_i.cut);
  c_error_sync_and_cut :
  cover property (@(posedge clk_i) decision_i.valid && token_i.sync_error && token_i.cut);
  c_stray_word :
  cover property (@(posedge clk_i) stray_i);

  // Decisions
  c_trigger :
  cover property (@(posedge clk_i) good && decision_i.trigger);
  c_no_trigger :
  cover property (@(posedge clk_i) good && !decision_i.trigger && config_i.trigger_enable);
  c_trigger_disabled :
  cover property (@(posedge clk_i) good && !config_i.trigger_enable);
  c_lane_error_frame :
  cover property (@(posedge clk_i) good && decision_i.lane_error);
  c_score_saturated_high :
  cover property (@(posedge clk_i) good && decision_i.score == SCORE_MAX);
  c_score_saturated_low :
  cover property (@(posedge clk_i) good && decision_i.score == SCORE_MIN);
  c_back_to_back :
  cover property (@(posedge clk_i) good && decided_q);

  // Banks
  c_bank0_used :
  cover property (@(posedge clk_i) good && !decision_i.bank);
  c_bank1_used :
  cover property (@(posedge clk_i) good && decision_i.bank);
  c_bank_change :
  cover property (@(posedge clk_i) good && decided_q && decision_i.bank != bank_q);
  c_latest_bank1 :
  cover property (@(posedge clk_i) rst_ni && latest_bank_i);
  c_both_banks_in_use :
  cover property (@(posedge clk_i) rst_ni && bank_in_use_i == 2'b11);
  c_write_bank0 :
  cover property (@(posedge clk_i) tree_write_i.valid && !tree_write_i.bank);
  c_write_bank1 :
  cover property (@(posedge clk_i) tree_write_i.valid && tree_write_i.bank);
  c_write_refused_bank0 :
  cover property (@(posedge clk_i) rst_ni && write_i && !write_accept_i && window0);
  c_write_refused_bank1 :
  cover property (@(posedge clk_i) rst_ni && write_i && !write_accept_i && window1);

  // Counters
  c_frames_low_byte_wrap :
  cover property (@(posedge clk_i)
      core_rst_ni && !clear_counters && decision_i.valid && frames_low == 8'hFF);
  c_triggers_low_byte_wrap :
  cover property (@(posedge clk_i)
      core_rst_ni && !clear_counters && decision_i.trigger && triggers_low == 8'hFF);
  c_frame_counter_wrap :
  cover property (@(posedge clk_i)
      good && decided_q && decision_i.counter == '0 && counter_q == '1);
  c_clear_counters :
  cover property (@(posedge clk_i) clear_counters);
  c_read_upsets :
  cover property (@(posedge clk_i) rst_ni && read_i && pointer_i == ADDR_UPSETS);

  // Upsets corrected, by group kind
  c_upset_receiver :
  cover property (@(posedge clk_i) rst_ni && receiver_upset_i);
  c_upset_sequencer :
  cover property (@(posedge clk_i) rst_ni && sequencer_upset_i);
  c_upset_store :
  cover property (@(posedge clk_i) rst_ni && store_upset_i);
  c_upset_i2c_target :
  cover property (@(posedge clk_i) rst_ni && bus_upset_i);
  c_upset_registers :
  cover property (@(posedge clk_i) rst_ni && regs_upset_i && !bus_upset_i);
  c_upset_reset_copy :
  cover property (@(posedge clk_i)
      rst_ni && (!(stage1_i inside {3'b000, 3'b111}) || !(stage2_i inside {3'b000, 3'b111})));
  c_upset_sequencer_last_word :
  cover property (@(posedge clk_i)
      sequencer_upset_i && in_frame && word == WORD_INDEX_W'(LAST_WORD));

  // Resets
  c_reset_in_traffic :
  cover property (@(posedge clk_i) !rst_ni && rst_q && in_flight);
  c_reset_then_start :
  cover property (@(posedge clk_i)
      rst_ni && since_rst == SINCE_W'(ENTRY_CYCLES) && in_traffic && start);
  c_reset_then_i2c :
  cover property (@(posedge clk_i) rst_ni && since_rst <= SINCE_W'(ENTRY_CYCLES) && i2c_start);

endmodule

bind bae_classifier bae_classifier_cover u_classifier_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .core_rst_ni      (rst_n),
    .stage1_i         (u_reset.stage1_q),
    .stage2_i         (u_reset.stage2_q),
    .link_sof_i       (link_sof_i),
    .link_valid_i     (link_valid_i),
    .scl_i            (scl_i),
    .sda_i            (sda_i),
    .decision_i       (decision_o),
    .token_i          (u_decision_sequencer.token_o),
    .stray_i          (u_link_receiver.stray_o),
    .config_i         (u_classifier_regs.config_o),
    .latest_bank_i    (u_decision_sequencer.latest_bank_o),
    .bank_in_use_i    (u_decision_sequencer.bank_in_use_o),
    .pointer_i        (u_classifier_regs.u_bus.pointer_o),
    .write_i          (u_classifier_regs.u_bus.write_o),
    .write_data_i     (u_classifier_regs.u_bus.write_data_o),
    .write_accept_i   (u_classifier_regs.u_bus.write_accept_i),
    .read_i           (u_classifier_regs.u_bus.read_o),
    .tree_write_i     (u_classifier_regs.tree_write_o),
    .receiver_upset_i (u_link_receiver.upset_o),
    .sequencer_upset_i(u_decision_sequencer.upset_o),
    .store_upset_i    (u_tree_store.upset_o),
    .bus_upset_i      (u_classifier_regs.u_bus.upset_o),
    .regs_upset_i     (u_classifier_regs.upset_o)
);
