// Adds one leaf per tree and the bias, saturates the score to 16 bits and
// compares it with the decision threshold. The first two adder levels run in
// the last level stage of the tree evaluator, the rest with the threshold
// compare in the score stage. Each stage register loads once per frame behind
// its own clock gate and holds until the next complete frame, at least eight
// cycles later, so the score, counter and lane-error flag stay put until the
// decision leaves. The decision's valid, error and bank come from the
// sequencer's token, and the datapath fields are forced to 0 unless the token
// is valid and without error.
`include "bae_assert.svh"

module bae_score_unit
  import bae_classifier_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the root, last level and score fields are read
    // verilator lint_off UNUSEDSIGNAL
    input  bae_stage_t                     stage_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bae_leaf_t      [    TREES-1:0] leaf_i,
    input  logic           [COUNTER_W-1:0] counter_i,
    input  logic                           lane_error_i,
    input  bae_tree_bank_t [    BANKS-1:0] bank_i,
    input  logic                           trigger_enable_i,
    input  bae_token_t                     token_i,
    output bae_decision_t                  decision_o
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = TREES / GROUP;
  localparam int unsigned GROUP_SUM_W = LEAF_W + $clog2(GROUP);
  localparam int unsigned LEAF_SUM_W = LEAF_W + $clog2(TREES);
  localparam int unsigned TOTAL_W = (LEAF_SUM_W > SCORE_W ? LEAF_SUM_W : SCORE_W) + 1;
  localparam int unsigned LAST_LEVEL = DEPTH - 1;

  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic signed [LEAF_SUM_W-1:0] leaf_sum_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam total_t SCORE_MAX = total_t'(2 ** (SCORE_W - 1) - 1);
  localparam total_t SCORE_MIN = -total_t'(2 ** (SCORE_W - 1));

  logic                       frame_clock;
  logic                       sum_clock;
  logic                       score_clock;
  logic       [COUNTER_W-1:0] counter_q;
  logic                       lane_error_q;
  group_sum_t [   GROUPS-1:0] group_sum;
  group_sum_t [   GROUPS-1:0] group_sum_q;
  leaf_sum_t                  leaf_sum;
  total_t                     total;
  bae_score_t                 threshold;
  bae_score_t                 score;
  bae_score_t                 score_q;
  logic                       trigger;
  logic                       trigger_q;
  logic                       error;

  // Frame fields, captured with the root
  bae_clock_gate u_frame_gate (
      .clk_i   (clk_i),
      .enable_i(stage_i.level_load[0]),
      .gclk_o  (frame_clock)
  );

  always_ff @(posedge frame_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q    <= '0;
      lane_error_q <= 1'b0;
    end else begin
      counter_q    <= counter_i;
      lane_error_q <= lane_error_i;
    end
  end

  // Sum stage, with the last level: the first two adder levels
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < GROUP; k++) begin
        group_sum[g] += group_sum_t'(leaf_i[GROUP*g+k]);
      end
    end
  end

  bae_clock_gate u_sum_gate (
      .clk_i   (clk_i),
      .enable_i(stage_i.level_load[LAST_LEVEL]),
      .gclk_o  (sum_clock)
  );

  always_ff @(posedge sum_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q <= '0;
    end else begin
      group_sum_q <= group_sum;
    end
  end

  // Score stage: the remaining levels, the bias, saturation and the
  // threshold compare
  always_comb begin
    leaf_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      leaf_sum += leaf_sum_t'(group_sum_q[g]);
    end

    total = total_t'(leaf_sum) + total_t'(bank_i[stage_i.score_bank].bias);

    if (total > SCORE_MAX) begin
      score = bae_score_t'(SCORE_MAX);
    end else if (total < SCORE_MIN) begin
      score = bae_score_t'(SCORE_MIN);
    end else begin
      score = bae_score_t'(total);
    end
  end

  // The compare takes the total before saturation, to keep it off the end of
  // the saturation. The two agree for every threshold but -32768, which
  // every score meets.
  assign threshold = bank_i[stage_i.score_bank].threshold;
  assign trigger = trigger_enable_i &&
      (threshold == bae_score_t'(SCORE_MIN) || total >= total_t'(threshold));

  bae_clock_gate u_score_gate (
      .clk_i   (clk_i),
      .enable_i(stage_i.score_load),
      .gclk_o  (score_clock)
  );

  always_ff @(posedge score_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      score_q   <= '0;
      trigger_q <= 1'b0;
    end else begin
      score_q   <= score;
      trigger_q <= trigger;
    end
  end

  // Decision
  assign error = token_i.sync_error || token_i.crc_error || token_i.cut;

  always_comb begin
    decision_o = '0;
    if (token_i.valid) begin
      decision_o.valid = 1'b1;
      decision_o.error = error;
      if (!error) begin
        decision_o.trigger    = trigger_q;
        decision_o.lane_error = lane_error_q;
        decision_o.bank       = token_i.bank;
        decision_o.score      = score_q;
        decision_o.counter    = counter_q;
      end
    end
  end

  // Assertions
  `BAE_ASSERT_INIT(a_groups_cover_trees, GROUPS * GROUP == TREES)
  `BAE_ASSERT(a_score_follows_sum,
              stage_i.level_load[LAST_LEVEL] |=> stage_i.score_load && stage_i.score_bank == $past
              (stage_i.level_bank[LAST_LEVEL]), clk_i, rst_ni)
  `BAE_ASSERT(a_decision_of_score, stage_i.score_load |=> token_i.valid && token_i.bank == $past
                                   (stage_i.score_bank), clk_i, rst_ni)
  `BAE_ASSERT(a_decision_has_score, token_i.valid && !error |-> $past(stage_i.score_load), clk_i,
              rst_ni)
  `BAE_ASSERT(a_trigger_of_saturated_score,
              stage_i.score_load && trigger_enable_i |-> trigger == (score >= threshold), clk_i,
              rst_ni)

endmodule
