`include "bae_assert.svh"

// Decision sequencer. Every frame that ends gets a token in a triplicated
// delay line of slots, placed so that it reaches the decision register 12
// cycles after the frame's start of frame, however early the frame was cut.
// Complete frames drive the load strobes of the datapath stages as their
// tokens pass slots 2, 1 and 0. The sequencer also keeps the latest bank and
// works out which banks are in use. The state is clocked on change, because
// it holds for three cycles of every frame even in back-to-back traffic.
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

  localparam int unsigned SUM_SLOT = RESULT_STAGE - SUM_STAGE;
  localparam int unsigned SCORE_SLOT = RESULT_STAGE - SCORE_STAGE;
  localparam int unsigned RESULT_SLOT = 0;

  // slot[0] holds the token whose decision is due in the next cycle
  typedef struct packed {
    bae_token_t [TOKEN_SLOTS-1:0] slot;
    bae_token_t                   token;
    logic                         latest_bank;
  } state_t;

  // A frame that ended at word k enters slot 9 - k, so that every frame
  // reaches the decision 12 cycles after its start. Word 0 cannot end a frame;
  // it is placed as word 1 so that no encoding of the input is illegal.
  function automatic int unsigned entry_slot(input logic [WORD_INDEX_W-1:0] last_word);
    int unsigned words;
    words = (last_word == '0) ? 1 : int'(last_word);
    return TOKEN_SLOTS - words;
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

    shifted = {bae_token_t'('0), state_q.slot[TOKEN_SLOTS-1:1]};
    state_d.slot = shifted;
    if (frame_end_i.valid) begin
      state_d.slot[entry_slot(frame_end_i.last_word)] = entering;
    end

    state_d.token = state_q.slot[RESULT_SLOT];

    if (good_frame) begin
      state_d.latest_bank = frame_end_i.bank;
    end
  end

  bae_tmr_reg #(
      .WIDTH          ($bits(state_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(upset_o)
  );

  // Stage strobes, for frames of eight words only
  function automatic logic complete(input logic valid, input logic cut);
    return valid && !cut;
  endfunction

  always_comb begin
    stage_o             = '0;
    stage_o.node_load   = frame_end_i.valid && !frame_end_i.cut;
    stage_o.node_bank   = frame_end_i.bank;
    stage_o.sum_load    = complete(state_q.slot[SUM_SLOT].valid, state_q.slot[SUM_SLOT].cut);
    stage_o.sum_bank    = state_q.slot[SUM_SLOT].bank;
    stage_o.score_load  = complete(state_q.slot[SCORE_SLOT].valid, state_q.slot[SCORE_SLOT].cut);
    stage_o.score_bank  = state_q.slot[SCORE_SLOT].bank;
    stage_o.result_load = complete(state_q.slot[RESULT_SLOT].valid, state_q.slot[RESULT_SLOT].cut);
    stage_o.result_bank = state_q.slot[RESULT_SLOT].bank;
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
  `BAE_ASSERT(CompleteEntersSumSlot, stage_o.node_load |=> stage_o.sum_load, clk_i, rst_ni)
  `BAE_ASSERT(
      StagesInOrder,
      stage_o.sum_load |=> stage_o.score_load ##1 stage_o.result_load ##1 token_o.valid && !token_o.cut,
      clk_i, rst_ni)
  `BAE_ASSERT(EntryFree, frame_end_i.valid |-> !shifted[entry_slot(frame_end_i.last_word)].valid,
              clk_i, rst_ni)
  `BAE_ASSERT(LatestBankInUse, bank_in_use_o[state_q.latest_bank], clk_i, rst_ni)

endmodule
