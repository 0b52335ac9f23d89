`include "bae_assert.svh"

// Input capture. Each lane receiver aligns and locks its own lane, and the
// sequencer's deskew picks either the aligned word or the one before it, so
// word w of every lane is seen at phase w. In that cycle the two channels of
// the word are calibrated with the shifts of the frame's bank and written into
// their slot of the capture register, while the lane's headers and lock are
// checked. After word 7 the capture register is copied once into the conv
// operand register, with the channels of every lane that was not good zeroed.
module bae_input_capture
  import bae_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic             [   LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    input  bae_config_t                                      config_i,
    input  bae_seq_t                                         seq_i,
    input  logic             [   LANES-1:0]                  deskew_i,
    input  bae_bank_t        [         1:0]                  bank_i,
    output bae_lane_status_t [   LANES-1:0]                  lane_status_o,
    output bae_act_t         [CHANNELS-1:0]                  operand_o,
    output logic                                             frame_lane_error_o,
    output logic             [   LANES-1:0]                  lane_error_o,
    output logic             [   LANES-1:0]                  lane_loss_o,
    output logic                                             upset_o
);

  localparam int unsigned HEADER_W = $bits(HEADER_START);

  // Word w is deskewed at phase w, one cycle ahead of its capture slot, and
  // the operands are loaded in the cycle after the last word is captured.
  localparam int unsigned WORD_START = CAPTURE_START - 1;
  localparam int unsigned LOAD_START = OPERAND_START - 1;

  // Lanes and deskew
  logic [LANES-1:0][LANE_WORD_W-1:0] aligned;
  logic [LANES-1:0][LANE_WORD_W-1:0] delayed_q;
  logic [LANES-1:0][LANE_WORD_W-1:0] deskewed;
  logic [LANES-1:0] locked;
  logic [LANES-1:0] loss;
  logic [LANES-1:0] lane_upset;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bae_lane_rx u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .word_i   (lane_word_i[l]),
        .aligned_o(aligned[l]),
        .locked_o (locked[l]),
        .status_o (lane_status_o[l]),
        .loss_o   (loss[l]),
        .upset_o  (lane_upset[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delayed_q <= '0;
    end else begin
      delayed_q <= aligned;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      deskewed[l] = deskew_i[l] ? delayed_q[l] : aligned[l];
    end
  end

  // Stage decode
  logic [PHASE_W-1:0] word_step;
  // The records' other fields belong to later stages
  /* verilator lint_off UNUSEDSIGNAL */
  bae_record_t word_record;
  bae_record_t load_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load_enable;

  assign word_step   = stage_step(seq_i, WORD_START);
  assign word_record = stage_record(seq_i, WORD_START);
  assign load_record = stage_record(seq_i, LOAD_START);
  assign load_enable = (stage_step(seq_i, LOAD_START) == '0) && load_record.valid;

  // Good lane check
  logic [LANES-1:0] frame_enable_d;
  logic [LANES-1:0] frame_enable_q;
  logic [LANES-1:0] good_d;
  logic [LANES-1:0] good_q;
  logic frame_enable_mismatch;
  logic good_mismatch;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [HEADER_W-1:0] header;
      header = deskewed[l][LANE_WORD_W-1-:HEADER_W];
      if (word_step == '0) begin
        frame_enable_d[l] = config_i.lane_enable[l];
        good_d[l] = config_i.lane_enable[l] && locked[l] && (header == HEADER_START);
      end else begin
        frame_enable_d[l] = frame_enable_q[l];
        good_d[l] = good_q[l] && locked[l] && (header == HEADER_NEXT);
      end
    end
  end

  bae_tmr_reg #(
      .WIDTH(LANES)
  ) u_frame_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frame_enable_d),
      .q_o       (frame_enable_q),
      .mismatch_o(frame_enable_mismatch)
  );

  bae_tmr_reg #(
      .WIDTH(LANES)
  ) u_good (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (good_d),
      .q_o       (good_q),
      .mismatch_o(good_mismatch)
  );

  // Events
  assign lane_error_o = load_enable ? (frame_enable_q & ~good_q) : '0;
  assign lane_loss_o  = loss & config_i.lane_enable;
  assign upset_o      = (|lane_upset) | frame_enable_mismatch | good_mismatch;

  // Calibration
  bae_calib_t [LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] calib;
  bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] calibrated;

  assign calib = bank_i[word_record.bank].calib;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < CHANNELS_PER_WORD; k++) begin
        bae_sample_t shifted;
        shifted = deskewed[l][k*SAMPLE_W+:SAMPLE_W] >> calib[l][word_step][k];
        calibrated[l][k] = (shifted > SAMPLE_W'({ACT_W{1'b1}})) ? '1 : ACT_W'(shifted);
      end
    end
  end

  // Capture register, one gated slot per word
  bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] capture[WORDS_PER_FRAME];

  for (genvar w = 0; w < WORDS_PER_FRAME; w++) begin : g_word
    logic slot_enable;
    logic slot_clock;
    bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] slot_q;

    assign slot_enable = (word_step == PHASE_W'(w)) && word_record.valid;

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(slot_enable || !rst_ni),
        .gclk_o  (slot_clock)
    );

    always_ff @(posedge slot_clock or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= '0;
      end else begin
        slot_q <= calibrated;
      end
    end

    assign capture[w] = slot_q;
  end

  // Conv operand register
  bae_act_t [LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] operand_d;
  bae_act_t [LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] operand_q;
  logic frame_lane_error_q;
  logic operand_clock;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        operand_d[l][w] = good_q[l] ? capture[w][l] : '0;
      end
    end
  end

  bae_clock_gate u_operand_gate (
      .clk_i   (clk_i),
      .enable_i(load_enable || !rst_ni),
      .gclk_o  (operand_clock)
  );

  always_ff @(posedge operand_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q          <= '0;
      frame_lane_error_q <= 1'b0;
    end else begin
      operand_q          <= operand_d;
      frame_lane_error_q <= |(frame_enable_q & ~good_q);
    end
  end

  assign operand_o = operand_q;
  assign frame_lane_error_o = frame_lane_error_q;

  // Assertions
  `BAE_ASSERT_INIT(a_lanes_fill_map, LANES * CHANNELS_PER_LANE == CHANNELS)
  `BAE_ASSERT_INIT(a_load_after_capture, LOAD_START == CAPTURE_START + WORDS_PER_FRAME - 1)
  `BAE_ASSERT(a_error_at_load, lane_error_o != '0 |-> load_enable, clk_i, rst_ni)
  `BAE_ASSERT(a_loss_enabled_only, (lane_loss_o & ~config_i.lane_enable) == '0, clk_i, rst_ni)
  `BAE_ASSERT(a_error_flag, load_enable |=> frame_lane_error_o == (|$past(lane_error_o)), clk_i,
              rst_ni)

  for (genvar l = 0; l < LANES; l++) begin : g_check
    `BAE_ASSERT(a_bad_lane_zeroed, load_enable && !good_q[l] |=> operand_q[l] == '0, clk_i, rst_ni)
  end

endmodule
