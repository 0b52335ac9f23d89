`include "bae_assert.svh"

// Input capture. Each lane receiver aligns and locks its own lane, and the
// sequencer's deskew picks either the aligned word or the one before it, so
// word w of every lane is seen at phase w. In that cycle the two channels of
// the word are calibrated with the shifts of the frame's bank and written into
// their slot of the capture register, while the lane's headers and lock are
// checked. After word 7 the capture register is copied once into the conv
// operand register, with the channels of every lane that was not good zeroed.
// The stage controls are decoded a cycle early from the sequencer's next view
// and sit in triplicated registers beside their loads.
module bae_input_capture
  import bae_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic             [   LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    input  bae_config_t                                      config_i,
    input  bae_seq_t                                         seq_next_i,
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

  // Select lines by bank and word. Three control groups are shared, and
  // every clock gate has a group of its own.
  localparam int unsigned SELECT_LINES = 2 * WORDS_PER_FRAME;
  localparam int unsigned CONTROL_GROUPS = 3 + WORDS_PER_FRAME + LANES;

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

  // Stage controls
  // Each decode takes a whole view and reads only the fields of its stage.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SELECT_LINES-1:0] word_select(input bae_seq_t view);
    logic [SELECT_LINES-1:0] lines;
    lines = '0;
    lines[{stage_record(view, WORD_START).bank, stage_step(view, WORD_START)}] = 1'b1;
    return lines;
  endfunction

  function automatic logic word_first(input bae_seq_t view);
    return stage_step(view, WORD_START) == '0;
  endfunction

  function automatic logic word_load(input bae_seq_t view, input int unsigned word);
    return (stage_step(view, WORD_START) == PHASE_W'(word)) && stage_record(view, WORD_START).valid;
  endfunction

  function automatic logic operand_load(input bae_seq_t view);
    return (stage_step(view, LOAD_START) == '0) && stage_record(view, LOAD_START).valid;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CONTROL_GROUPS-1:0] control_mismatch;
  logic [SELECT_LINES-1:0] shift_select;
  logic first_word;
  logic load_strobe;

  // Bank and word select of the calibration shifts, one line per bank and word
  bae_tmr_reg #(
      .WIDTH      (SELECT_LINES),
      .RESET_VALUE(word_select(SEQ_RESET_VIEW))
  ) u_word_select (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (word_select(seq_next_i)),
      .q_o       (shift_select),
      .mismatch_o(control_mismatch[0])
  );

  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(word_first(SEQ_RESET_VIEW))
  ) u_word_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (word_first(seq_next_i)),
      .q_o       (first_word),
      .mismatch_o(control_mismatch[1])
  );

  // Lane events and the frame's lane-error flag
  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(operand_load(SEQ_RESET_VIEW))
  ) u_operand_strobe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (operand_load(seq_next_i)),
      .q_o       (load_strobe),
      .mismatch_o(control_mismatch[2])
  );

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
      if (first_word) begin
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
  assign lane_error_o = load_strobe ? (frame_enable_q & ~good_q) : '0;
  assign lane_loss_o  = loss & config_i.lane_enable;
  assign upset_o      = (|lane_upset) | frame_enable_mismatch | good_mismatch | (|control_mismatch);

  // Calibration
  bae_calib_t [1:0][LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] calib;
  bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] calibrated;

  assign calib[0] = bank_i[0].calib;
  assign calib[1] = bank_i[1].calib;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < CHANNELS_PER_WORD; k++) begin
        bae_calib_t  shift;
        bae_sample_t shifted;
        shift = '0;
        for (int b = 0; b < 2; b++) begin
          for (int w = 0; w < WORDS_PER_FRAME; w++) begin
            shift |= calib[b][l][w][k] & {CALIB_W{shift_select[b*WORDS_PER_FRAME+w]}};
          end
        end
        shifted = deskewed[l][k*SAMPLE_W+:SAMPLE_W] >> shift;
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

    bae_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(word_load(SEQ_RESET_VIEW, w))
    ) u_gate_enable (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (word_load(seq_next_i, w)),
        .q_o       (slot_enable),
        .mismatch_o(control_mismatch[3+w])
    );

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(slot_enable),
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

  // Conv operand register, one gate per lane
  bae_act_t [LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] operand_q;
  logic [LANES-1:0] operand_enable;
  logic frame_lane_error_q;

  for (genvar l = 0; l < LANES; l++) begin : g_operand
    logic operand_clock;
    bae_act_t [WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] lane_q;

    bae_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(operand_load(SEQ_RESET_VIEW))
    ) u_gate_enable (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (operand_load(seq_next_i)),
        .q_o       (operand_enable[l]),
        .mismatch_o(control_mismatch[3+WORDS_PER_FRAME+l])
    );

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(operand_enable[l]),
        .gclk_o  (operand_clock)
    );

    always_ff @(posedge operand_clock or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_q <= '0;
      end else begin
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          lane_q[w] <= good_q[l] ? capture[w][l] : '0;
        end
      end
    end

    assign operand_q[l] = lane_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_lane_error_q <= 1'b0;
    end else if (load_strobe) begin
      frame_lane_error_q <= |(frame_enable_q & ~good_q);
    end
  end

  assign operand_o = operand_q;
  assign frame_lane_error_o = frame_lane_error_q;

  // Assertions
  `BAE_ASSERT_INIT(a_lanes_fill_map, LANES * CHANNELS_PER_LANE == CHANNELS)
  `BAE_ASSERT_INIT(a_load_after_capture, LOAD_START == CAPTURE_START + WORDS_PER_FRAME - 1)
  `BAE_ASSERT(a_error_at_load, lane_error_o != '0 |-> load_strobe, clk_i, rst_ni)
  `BAE_ASSERT(a_loss_enabled_only, (lane_loss_o & ~config_i.lane_enable) == '0, clk_i, rst_ni)
  `BAE_ASSERT(a_error_flag, load_strobe |=> frame_lane_error_o == (|$past(lane_error_o)), clk_i,
              rst_ni)
  `BAE_ASSERT(a_one_select_line, $onehot(shift_select), clk_i, rst_ni)
  `BAE_ASSERT(a_operand_gates_agree, operand_enable == {LANES{load_strobe}}, clk_i, rst_ni)
  `BAE_ASSERT(a_select_follows_view, 1'b1 |=> shift_select == word_select($past(seq_next_i)),
              clk_i, rst_ni)
  `BAE_ASSERT(a_strobe_follows_view, 1'b1 |=> load_strobe == operand_load($past(seq_next_i)),
              clk_i, rst_ni)

  for (genvar l = 0; l < LANES; l++) begin : g_check
    `BAE_ASSERT(a_bad_lane_zeroed, load_strobe && !good_q[l] |=> operand_q[l] == '0, clk_i, rst_ni)
  end

endmodule
