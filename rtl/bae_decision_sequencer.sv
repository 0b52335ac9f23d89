`include "bae_assert.svh"

// Decision sequencer. Every frame that ends gets a token in a triplicated
// delay line of slots, placed so that it reaches the decision register 12
// cycles after the frame's start of frame, however early the frame was cut.
// Complete frames drive the load strobes of the tree levels below the root
// and of the score stage as their tokens pass slots 2, 1 and 0. The sequencer also keeps the latest bank and
// works out which banks are in use.
//
// An empty slot keeps the fields of the last token it held, so only valid
// bits move in steady traffic. The state is held in three groups: the valid
// bits of the slots that complete frames pass (plain copies, they change in
// five cycles of eight), the fields of those slots, and the far slots with
// the latest bank. The last two only change when a cut frame or a token with
// other fields arrives, so they are clocked on change.
module bae_decision_sequencer
  import bae_classifier_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  bae_frame_end_t             frame_end_i,
    input  logic                       crc_ok_i,
    input  bae_receiving_t             receiving_i,
    output bae_stage_t                 stage_o,
    output bae_token_t                 token_o,
    output logic                       latest_bank_o,
    output logic           [BANKS-1:0] bank_in_use_o,
    output logic                       upset_o
);

  // A complete frame's token is in slot SCORE_STAGE - ROOT_STAGE - l when
  // level l >= 1 compares, and in slot 0 in the score stage
  localparam int unsigned SCORE_SLOT = 0;
  localparam int unsigned FIRST_LEVEL_SLOT = SCORE_STAGE - ROOT_STAGE - 1;

  // Slots 0 to NEAR_SLOTS - 1 are the ones a complete frame passes
  localparam int unsigned NEAR_SLOTS = FIRST_LEVEL_SLOT + 1;
  localparam int unsigned FAR_SLOTS = TOKEN_SLOTS - NEAR_SLOTS;
  localparam int unsigned FIELDS_W = $bits(bae_token_t) - 1;

  // slot[0] holds the token whose decision is due in the next cycle
  typedef struct packed {
    bae_token_t [TOKEN_SLOTS-1:0] slot;
    bae_token_t                   token;
    logic                         latest_bank;
  } state_t;

  typedef logic [FIELDS_W-1:0] fields_t;

  typedef struct packed {
    bae_token_t [FAR_SLOTS-1:0] slot;
    logic                       latest_bank;
  } far_t;

  // A frame that ended at word k enters slot 9 - k, so that every frame
  // reaches the decision 12 cycles after its start. Word 0 cannot end a frame;
  // it is placed as word 1 so that no encoding of the input is illegal.
  function automatic int unsigned entry_slot(input logic [WORD_INDEX_W-1:0] last_word);
    int unsigned words;
    words = (last_word == '0) ? 1 : int'(last_word);
    return TOKEN_SLOTS - words;
  endfunction

  // Next content of a slot whose predecessor holds source
  function automatic bae_token_t follow(input bae_token_t held, input bae_token_t source);
    if (source.valid) begin
      return source;
    end
    follow = held;
    follow.valid = 1'b0;
  endfunction

  state_t                       state_d;
  state_t                       state_q;
  bae_token_t [TOKEN_SLOTS-1:0] shifted;
  bae_token_t                   entering;
  logic                         good_frame;

  always_comb begin
    entering = '0;
    entering.valid = frame_end_i.valid;
    entering.bank = frame_end_i.bank;
    entering.sync_error = frame_end_i.sync_error;
    entering.crc_error = !frame_end_i.cut && !crc_ok_i;
    entering.cut = frame_end_i.cut;

    good_frame = frame_end_i.valid && !frame_end_i.cut && !frame_end_i.sync_error && crc_ok_i;
  end

  always_comb begin
    state_d = state_q;

    for (int s = 0; s < TOKEN_SLOTS - 1; s++) begin
      shifted[s] = follow(state_q.slot[s], state_q.slot[s+1]);
    end
    shifted[TOKEN_SLOTS-1] = follow(state_q.slot[TOKEN_SLOTS-1], '0);
    state_d.slot = shifted;
    if (frame_end_i.valid) begin
      state_d.slot[entry_slot(frame_end_i.last_word)] = entering;
    end

    state_d.token = follow(state_q.token, state_q.slot[SCORE_SLOT]);

    if (good_frame) begin
      state_d.latest_bank = frame_end_i.bank;
    end
  end

  // State groups
  logic    [NEAR_SLOTS:0] valid_d;
  logic    [NEAR_SLOTS:0] valid_q;
  fields_t [NEAR_SLOTS:0] fields_d;
  fields_t [NEAR_SLOTS:0] fields_q;
  far_t                   far_d;
  far_t                   far_q;
  logic                   valid_upset;
  logic                   fields_upset;
  logic                   far_upset;

  always_comb begin
    valid_d[NEAR_SLOTS]  = state_d.token.valid;
    fields_d[NEAR_SLOTS] = state_d.token[FIELDS_W-1:0];
    for (int s = 0; s < NEAR_SLOTS; s++) begin
      valid_d[s]  = state_d.slot[s].valid;
      fields_d[s] = state_d.slot[s][FIELDS_W-1:0];
    end
    far_d.slot        = state_d.slot[TOKEN_SLOTS-1:NEAR_SLOTS];
    far_d.latest_bank = state_d.latest_bank;

    state_q.token     = {valid_q[NEAR_SLOTS], fields_q[NEAR_SLOTS]};
    for (int s = 0; s < NEAR_SLOTS; s++) begin
      state_q.slot[s] = {valid_q[s], fields_q[s]};
    end
    state_q.slot[TOKEN_SLOTS-1:NEAR_SLOTS] = far_q.slot;
    state_q.latest_bank = far_q.latest_bank;
  end

  bae_tmr_reg #(
      .WIDTH($bits(valid_d))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (valid_d),
      .q_o       (valid_q),
      .mismatch_o(valid_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(fields_d)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_fields (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fields_d),
      .q_o       (fields_q),
      .mismatch_o(fields_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(far_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_far (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (far_d),
      .q_o       (far_q),
      .mismatch_o(far_upset)
  );

  assign upset_o = valid_upset || fields_upset || far_upset;

  // Stage strobes, for frames of eight words only
  function automatic logic complete(input logic valid, input logic cut);
    return valid && !cut;
  endfunction

  always_comb begin
    stage_o               = '0;
    stage_o.level_load[0] = frame_end_i.valid && !frame_end_i.cut;
    stage_o.level_bank[0] = frame_end_i.bank;
    for (int level = 1; level < DEPTH; level++) begin
      stage_o.level_load[level] = complete(state_q.slot[FIRST_LEVEL_SLOT+1-level].valid,
                                           state_q.slot[FIRST_LEVEL_SLOT+1-level].cut);
      stage_o.level_bank[level] = state_q.slot[FIRST_LEVEL_SLOT+1-level].bank;
    end
    stage_o.score_load = complete(state_q.slot[SCORE_SLOT].valid, state_q.slot[SCORE_SLOT].cut);
    stage_o.score_bank = state_q.slot[SCORE_SLOT].bank;
  end

  // A bank is in use from the cycle after its frame's start of frame to the
  // cycle before its decision, and while it is the latest bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_in_use_o[b] = state_q.latest_bank == 1'(b);
      if (receiving_i.active && receiving_i.bank == 1'(b)) begin
        bank_in_use_o[b] = 1'b1;
      end
      if (frame_end_i.valid && frame_end_i.bank == 1'(b)) begin
        bank_in_use_o[b] = 1'b1;
      end
      for (int s = 0; s < TOKEN_SLOTS; s++) begin
        if (state_q.slot[s].valid && state_q.slot[s].bank == 1'(b)) begin
          bank_in_use_o[b] = 1'b1;
        end
      end
    end
  end

  assign token_o       = state_q.token;
  assign latest_bank_o = state_q.latest_bank;

  // Assertions
  `BAE_ASSERT_INIT(a_levels_fill_latency, SCORE_STAGE + 1 == DECISION_LATENCY)
  for (genvar level = 1; level < DEPTH; level++) begin : g_level_check
    `BAE_ASSERT(a_level_in_order, stage_o.level_load[level-1] |=> stage_o.level_load[level], clk_i,
                rst_ni)
  end
  `BAE_ASSERT(a_score_after_levels,
              stage_o.level_load[DEPTH-1] |=> stage_o.score_load ##1 token_o.valid && !token_o.cut,
              clk_i, rst_ni)
  `BAE_ASSERT(a_entry_free, frame_end_i.valid |-> !shifted[entry_slot(frame_end_i.last_word)].valid,
              clk_i, rst_ni)
  `BAE_ASSERT(a_latest_bank_in_use, bank_in_use_o[state_q.latest_bank], clk_i, rst_ni)

endmodule
