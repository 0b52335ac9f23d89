// Link receiver and decision sequencer started from an arbitrary state,
// against a pair started from reset, with the same link inputs
module bae_classifier_recovery
  import bae_classifier_pkg::*;
(
    input logic                    clk_i,
    input bae_pkg::bae_link_word_t link_word_i,
    input logic                    link_sof_i,
    input logic                    link_valid_i
);

  localparam int unsigned RECOVERY_CYCLES = START_TO_DECISION;
  localparam int unsigned AGE_W = $clog2(RECOVERY_CYCLES + 1);
  localparam int unsigned COPIES = 3;

  // Pair from reset
  bae_frame_end_t              reference_frame_end;
  bae_frame_data_t             reference_frame_data;
  bae_receiving_t              reference_receiving;
  logic                        reference_stray;
  logic                        reference_receiver_upset;
  bae_stage_t                  reference_stage;
  bae_token_t                  reference_token;
  logic                        reference_latest_bank;
  logic            [BANKS-1:0] reference_bank_in_use;
  logic                        reference_sequencer_upset;

  bae_link_receiver u_reference_receiver (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .link_word_i (link_word_i),
      .link_sof_i  (link_sof_i),
      .link_valid_i(link_valid_i),
      .frame_end_o (reference_frame_end),
      .frame_data_o(reference_frame_data),
      .receiving_o (reference_receiving),
      .stray_o     (reference_stray),
      .upset_o     (reference_receiver_upset)
  );

  bae_decision_sequencer u_reference_sequencer (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .frame_end_i  (reference_frame_end),
      .crc_ok_i     (reference_frame_data.crc_ok),
      .receiving_i  (reference_receiving),
      .stage_o      (reference_stage),
      .token_o      (reference_token),
      .latest_bank_o(reference_latest_bank),
      .bank_in_use_o(reference_bank_in_use),
      .upset_o      (reference_sequencer_upset)
  );

  // Pair from an arbitrary state
  bae_frame_end_t              frame_end;
  bae_frame_data_t             frame_data;
  bae_receiving_t              receiving;
  logic                        stray;
  logic                        receiver_upset;
  bae_stage_t                  stage;
  bae_token_t                  token;
  logic                        latest_bank;
  logic            [BANKS-1:0] bank_in_use;
  logic                        sequencer_upset;

  bae_link_receiver u_receiver (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .link_word_i (link_word_i),
      .link_sof_i  (link_sof_i),
      .link_valid_i(link_valid_i),
      .frame_end_o (frame_end),
      .frame_data_o(frame_data),
      .receiving_o (receiving),
      .stray_o     (stray),
      .upset_o     (receiver_upset)
  );

  bae_decision_sequencer u_sequencer (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .frame_end_i  (frame_end),
      .crc_ok_i     (frame_data.crc_ok),
      .receiving_i  (receiving),
      .stage_o      (stage),
      .token_o      (token),
      .latest_bank_o(latest_bank),
      .bank_in_use_o(bank_in_use),
      .upset_o      (sequencer_upset)
  );

  // Strobes of b are strobes of a, with the same banks
  function automatic logic strobes_within(input bae_stage_t a, input bae_stage_t b);
    strobes_within = 1'b1;
    for (int level = 0; level < DEPTH; level++) begin
      if (b.level_load[level]) begin
        strobes_within &= a.level_load[level] && a.level_bank[level] == b.level_bank[level];
      end
    end
    if (b.score_load) strobes_within &= a.score_load && a.score_bank == b.score_bank;
  endfunction

  // Comparisons. Every strobe and token of a frame that started in cycle 0 or
  // later must be there in both pairs with the same bank, and the frame's
  // contents must match when the node stage loads them. From the first
  // decision of such a frame on, the pairs agree on everything but the latest
  // bank.
  logic strobes_kept;
  logic token_kept;
  logic contents_equal;
  logic outputs_equal;

  always_comb begin
    strobes_kept = strobes_within(stage, reference_stage);

    token_kept = !reference_token.valid || token == reference_token;

    contents_equal = !reference_stage.level_load[0] || (frame_data == reference_frame_data);

    // Banks without a strobe, the fields of an empty token and the bank and
    // sync flag of an idle receiver mean nothing
    outputs_equal = strobes_kept && strobes_within(reference_stage, stage) && token.valid ==
        reference_token.valid && (!token.valid || token == reference_token) && frame_end.valid ==
        reference_frame_end.valid && (!frame_end.valid || frame_end == reference_frame_end) &&
        receiving.active == reference_receiving.active &&
        (!receiving.active || receiving.bank == reference_receiving.bank) &&
        stray == reference_stray && !receiver_upset && !sequencer_upset;
  end

  // Cycle count, where cycle 0 holds the arbitrary state
  logic             restart;
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] age;

  assign age = restart ? '0 : age_q;

  // The root strobes of frames that started in cycle 0 or later, which are
  // the reference pair's, come at least a frame apart, so the evaluator's
  // path registers hold until the frame's last level has read them. Strobes
  // of the arbitrary pair match them from its recovery on.
  localparam int unsigned ROOT_SPACING = bae_pkg::WORDS_PER_FRAME;
  localparam int unsigned SPACING_W = $clog2(ROOT_SPACING + 1);

  logic [SPACING_W-1:0] root_gap_q;
  logic [SPACING_W-1:0] root_gap;
  logic                 root_spaced;

  assign root_gap    = restart ? SPACING_W'(ROOT_SPACING) : root_gap_q;
  assign root_spaced = !reference_stage.level_load[0] || root_gap == SPACING_W'(ROOT_SPACING);

  always_ff @(posedge clk_i) begin
    if (reference_stage.level_load[0]) begin
      root_gap_q <= SPACING_W'(1);
    end else if (root_gap != SPACING_W'(ROOT_SPACING)) begin
      root_gap_q <= root_gap + 1'b1;
    end else begin
      root_gap_q <= root_gap;
    end
  end

  always_ff @(posedge clk_i) begin
    age_q <= (age == AGE_W'(RECOVERY_CYCLES)) ? age : age + 1'b1;
  end

`ifdef FORMAL
  // The state groups that the receivers and sequencers clock on change are
  // plain copies here. A copy clocked on change loads d_i at every edge at
  // which it differs and holds otherwise, so from any state it holds the d_i
  // of the cycle before, as the tmr_reg proofs show. Its gate and comparator
  // double the time of this proof.
  defparam u_reference_sequencer.u_fields.CLOCK_ON_CHANGE = 1'b0;
  defparam u_reference_sequencer.u_far.CLOCK_ON_CHANGE = 1'b0;
  defparam u_sequencer.u_fields.CLOCK_ON_CHANGE = 1'b0;
  defparam u_sequencer.u_far.CLOCK_ON_CHANGE = 1'b0;
  defparam u_reference_receiver.u_frame.CLOCK_ON_CHANGE = 1'b0;
  defparam u_receiver.u_frame.CLOCK_ON_CHANGE = 1'b0;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign restart = !started_q;

  // The reference pair holds its reset state in cycle 0, and every register
  // of the other pair, copies that disagree included, is free there
  always_comb begin
    if (!started_q) begin
      for (int c = 0; c < COPIES; c++) begin
        assume (u_reference_receiver.u_control.copy_q[c] == '0);
        assume (u_reference_receiver.u_frame.copy_q[c] == '0);
        assume (u_reference_sequencer.u_state.copy_q[c] == '0);
        assume (u_reference_sequencer.u_fields.copy_q[c] == '0);
        assume (u_reference_sequencer.u_far.copy_q[c] == '0);
      end
    end
  end

  always_comb begin
    a_strobes_kept : assert (strobes_kept);
    a_token_kept : assert (token_kept);
    a_contents_equal : assert (contents_equal);
    a_root_spaced : assert (root_spaced);
    if (age == AGE_W'(RECOVERY_CYCLES)) begin
      a_recovered : assert (outputs_equal);
    end
  end

  // The bound is tight: a decision of the arbitrary state in cycle 11
  always_comb begin
    c_late_old_decision :
    cover (age == AGE_W'(RECOVERY_CYCLES - 1) && token.valid && !reference_token.valid);
  end
`else
  // The testbench scrambles the arbitrary pair and resets the other in a
  // restart cycle
  a_strobes_kept :
  assert property (@(posedge clk_i) strobes_kept);
  a_token_kept :
  assert property (@(posedge clk_i) token_kept);
  a_contents_equal :
  assert property (@(posedge clk_i) contents_equal);
  a_root_spaced :
  assert property (@(posedge clk_i) root_spaced);
  a_recovered :
  assert property (@(posedge clk_i) age == AGE_W'(RECOVERY_CYCLES) |-> outputs_equal);
`endif

endmodule
