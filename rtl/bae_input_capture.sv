`include "bae_assert.svh"

// Input capture. Each lane receiver aligns and locks its own lane, and the
// sequencer's deskew picks either the aligned word or the one before it, so
// word w of every lane is seen at phase w. In that cycle the two channels of
// the word are calibrated with the shifts of the frame's bank and written into
// their slot of the capture register, while the lane's headers and lock are
// checked. After word 7 the capture register is copied once into the conv
// operand register, with the channels of every lane that was not good zeroed.
// The stage controls are decoded a cycle early from the sequencer's next view
// into one triplicated register, and the selects and gate enables are decoded
// from its voted value.
module bae_input_capture
  import bae_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic             [   LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    input  bae_config_t                                      config_i,
    input  bae_seq_t                                         seq_next_i,
    input  logic             [   LANES-1:0]                  deskew_i,
    input  bae_bank_calib_t  [         1:0]                  calib_i,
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

  // Select lines by bank and word
  localparam int unsigned SELECT_LINES = 2 * WORDS_PER_FRAME;

  // Lanes and deskew
  logic [LANES-1:0][LANE_WORD_W-1:0] aligned;
  logic [LANES-1:0][LANE_WORD_W-1:0] delayed_q;
  logic [LANES-1:0][LANE_WORD_W-1:0] deskewed;
  logic [LANES-1:0] delay_enable;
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

  // Deskew delay
  // The delay of a lane loads only while its deskew is set or when the next
  // cycle is phase 0. The enable comes straight from the sequencer's voters,
  // not from a register of ours, because a deskew can turn on only at phase
  // 0 and the delay must load in the cycle before, which only the next view
  // announces.
  for (genvar l = 0; l < LANES; l++) begin : g_delay
    logic delay_clock;
    logic [LANE_WORD_W-1:0] lane_q;

    assign delay_enable[l] = deskew_i[l] || (seq_next_i.phase == '0);

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(delay_enable[l]),
        .gclk_o  (delay_clock)
    );

    always_ff @(posedge delay_clock or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_q <= '0;
      end else begin
        lane_q <= aligned[l];
      end
    end

    assign delayed_q[l] = lane_q;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      deskewed[l] = deskew_i[l] ? delayed_q[l] : aligned[l];
    end
  end

  // Stage controls
  // Valid bit, bank and step of the word stage, and the operand load. Each
  // decode takes a whole view and reads only the fields of its stage.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PHASE_W+2:0] word_stage(input bae_seq_t view);
    bae_record_t record;
    logic operand_load;
    record = stage_record(view, WORD_START);
    operand_load = (stage_step(view, LOAD_START) == '0) && stage_record(view, LOAD_START).valid;
    return {record.valid, record.bank, stage_step(view, WORD_START), operand_load};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic control_mismatch;
  logic [PHASE_W+2:0] stage_q;
  logic word_valid;
  logic word_bank;
  logic [PHASE_W-1:0] word_step;
  logic load_strobe;
  logic [SELECT_LINES-1:0] shift_select;
  logic first_word;
  logic [WORDS_PER_FRAME-1:0] slot_enable;
  logic [LANES-1:0] operand_enable;

  bae_tmr_reg #(
      .WIDTH      (PHASE_W + 3),
      .RESET_VALUE(word_stage(SEQ_RESET_VIEW))
  ) u_word_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (word_stage(seq_next_i)),
      .q_o       (stage_q),
      .mismatch_o(control_mismatch)
  );

  // Selects and gate enables, from the voted stage
  assign {word_valid, word_bank, word_step, load_strobe} = stage_q;

  always_comb begin
    shift_select = '0;
    shift_select[{word_bank, word_step}] = 1'b1;
    first_word = word_step == '0;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      slot_enable[w] = word_valid && (word_step == PHASE_W'(w));
    end
    operand_enable = {LANES{load_strobe}};
  end

  // Good lane check
  logic [LANES-1:0] frame_enable_d;
  logic [LANES-1:0] frame_enable_q;
  logic [LANES-1:0] good_d;
  logic [LANES-1:0] good_q;
  logic check_mismatch;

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

  // Both flags hold while the lanes are clean, so the group is clocked on change
  bae_tmr_reg #(
      .WIDTH          (2 * LANES),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_lane_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({frame_enable_d, good_d}),
      .q_o       ({frame_enable_q, good_q}),
      .mismatch_o(check_mismatch)
  );

  // Events
  assign lane_error_o = load_strobe ? (frame_enable_q & ~good_q) : '0;
  assign lane_loss_o  = loss & config_i.lane_enable;
  assign upset_o      = (|lane_upset) | check_mismatch | control_mismatch;

  // Calibration
  bae_calib_t [1:0][LANES-1:0][WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] calib;
  bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] calibrated;

  assign calib = calib_i;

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
    logic slot_clock;
    bae_act_t [LANES-1:0][CHANNELS_PER_WORD-1:0] slot_q;

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(slot_enable[w]),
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
  logic frame_lane_error_q;

  for (genvar l = 0; l < LANES; l++) begin : g_operand
    logic operand_clock;
    bae_act_t [WORDS_PER_FRAME-1:0][CHANNELS_PER_WORD-1:0] lane_q;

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
  `BAE_ASSERT(a_stage_follows_view, 1'b1 |=> stage_q == word_stage($past(seq_next_i)), clk_i,
              rst_ni)

  for (genvar l = 0; l < LANES; l++) begin : g_check
    `BAE_ASSERT(a_bad_lane_zeroed, load_strobe && !good_q[l] |=> operand_q[l] == '0, clk_i, rst_ni)
    `BAE_ASSERT(a_delay_current, deskew_i[l] |-> delayed_q[l] == $past(aligned[l]), clk_i, rst_ni)
  end

endmodule
