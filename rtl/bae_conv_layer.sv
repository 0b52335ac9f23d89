`include "bae_assert.svh"

// Convolution layer of the MAC array. The operand register holds the channel map for a whole
// frame, and each cycle the layer computes the P conv outputs of one filter, so a slot reads a
// fixed channel (one of two in the small build) while its weight follows the filter. Slots that
// only ever read the padding are not built, and a slot whose activation is zero, or whose frame is
// not valid, holds both operands at zero. The three pipeline stages sit behind clock gates that
// open for valid frames only.
module bae_conv_layer
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [CHANNELS-1:0] operand_i,
    input bae_weight_t [1:0][FILTERS-1:0][TAPS-1:0] weight_i,
    input bae_shift_t [1:0] shift_i,
    output bae_act_t [CONV_PER_CYCLE-1:0] activation_o,
    output logic [CONV_PER_CYCLE-1:0] nonzero_o
);

  // Each filter's positions are split into PARTS sets of P
  localparam int unsigned PARTS = POSITIONS / CONV_PER_CYCLE;
  localparam int unsigned PART_BITS = $clog2(PARTS);
  localparam int unsigned FILTER_W = $clog2(FILTERS);
  localparam int unsigned PAIRS = (TAPS + 1) / 2;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned TREE_STAGE = CONV_ISSUE_START + 1;
  localparam int unsigned RESULT_STAGE = CONV_RESULT_START - 1;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef pair_t [PAIRS-1:0] pairs_t;

  // Channel under a tap, or -1 in the padding
  function automatic int tap_channel(input int unsigned position, input int unsigned tap);
    int x;
    int y;
    x = 2 * int'(position % CONV_W) + int'(tap % 3) - 1;
    y = 2 * int'(position / CONV_W) + int'(tap / 3) - 1;
    if (x < 0 || y < 0 || x >= int'(MAP_W) || y >= int'(MAP_H)) return -1;
    return y * int'(MAP_W) + x;
  endfunction

  function automatic bit slot_built(input int unsigned slot, input int unsigned tap);
    for (int unsigned part = 0; part < PARTS; part++) begin
      if (tap_channel(part * CONV_PER_CYCLE + slot, tap) >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Balanced sum of the first-level pairs
  function automatic bae_conv_acc_t tree_sum(input pairs_t pairs);
    bae_conv_acc_t [PAIRS-1:0] node;
    for (int unsigned i = 0; i < PAIRS; i++) begin
      node[i] = bae_conv_acc_t'(pairs[i]);
    end
    for (int unsigned count = PAIRS; count > 1; count = (count + 1) >> 1) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
    end
    return node[0];
  endfunction

  // We shift by s - 1, add one and drop one more bit. That equals
  // (r + 2^(s-1)) >> s for every s from 1 to 31 without a 32-bit adder.
  function automatic bae_act_t requantize(input bae_conv_acc_t sum, input bae_shift_t shift);
    logic [CONV_ACC_W-1:0] positive;
    logic [CONV_ACC_W-1:0] rounded;
    positive = sum[CONV_ACC_W-1] ? '0 : sum;
    if (shift == '0) begin
      rounded = positive;
    end else begin
      rounded = ((positive >> (shift - 1'b1)) + 1'b1) >> 1;
    end
    return (rounded > CONV_ACC_W'({ACT_W{1'b1}})) ? '1 : rounded[ACT_W-1:0];
  endfunction

  // Issue controls
  logic                       issue_valid;
  logic                       issue_bank;
  logic        [ PHASE_W-1:0] issue_step;
  logic        [ PHASE_W-1:0] issue_part;
  logic        [FILTER_W-1:0] issue_filter;
  bae_weight_t [    TAPS-1:0] weight_row;

  always_comb begin
    issue_valid  = stage_record(seq_i, CONV_ISSUE_START).valid;
    issue_bank   = stage_record(seq_i, CONV_ISSUE_START).bank;
    issue_step   = stage_step(seq_i, CONV_ISSUE_START);
    issue_part   = issue_step & PHASE_W'(PARTS - 1);
    issue_filter = issue_step[PART_BITS+:FILTER_W];
    weight_row   = weight_i[issue_bank][issue_filter];
  end

  // Multiplier slots
  bae_product_t [CONV_PER_CYCLE-1:0][TAPS-1:0] product;

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_slot
    for (genvar t = 0; t < TAPS; t++) begin : g_tap
      if (slot_built(j, t)) begin : g_multiplier
        bae_act_t    [PARTS-1:0] candidate;
        bae_act_t                activation;
        logic                    nonzero;
        logic                    active;
        bae_act_t                multiplicand;
        bae_weight_t             weight;

        for (genvar g = 0; g < PARTS; g++) begin : g_part
          localparam int CHANNEL = tap_channel(g * CONV_PER_CYCLE + j, t);
          if (CHANNEL < 0) begin : g_outside
            assign candidate[g] = '0;
          end else begin : g_channel
            assign candidate[g] = operand_i[CHANNEL];
          end
        end

        always_comb begin
          activation = '0;
          for (int unsigned g = 0; g < PARTS; g++) begin
            if (issue_part == PHASE_W'(g)) begin
              activation = candidate[g];
            end
          end
        end

        // Operand isolation, also for frames that are not valid
        assign nonzero = |activation;
        assign active = issue_valid && nonzero;
        assign multiplicand = active ? activation : '0;
        assign weight = active ? weight_row[t] : '0;
        assign product[j][t] = active ? $signed({1'b0, multiplicand}) * weight : bae_product_t'(0);

        `BAE_ASSERT(a_operands_held,
                    (!nonzero && $past(!nonzero)) |-> $stable({multiplicand, weight}), clk_i,
                    rst_ni)
        `BAE_ASSERT(a_operands_idle, (!issue_valid || !nonzero) |-> {multiplicand, weight} == '0,
                    clk_i, rst_ni)
      end else begin : g_padding
        assign product[j][t] = '0;
      end
    end
  end

  // Products and first adder level
  logic                        issue_clk;
  pairs_t [CONV_PER_CYCLE-1:0] pair_d;
  pairs_t [CONV_PER_CYCLE-1:0] pair_q;

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_pair_slot
    for (genvar i = 0; i < PAIRS; i++) begin : g_pair
      if (2 * i + 1 < TAPS) begin : g_add
        assign pair_d[j][i] = pair_t'(product[j][2*i]) + pair_t'(product[j][2*i+1]);
      end else begin : g_pass
        assign pair_d[j][i] = pair_t'(product[j][2*i]);
      end
    end
  end

  bae_clock_gate u_issue_gate (
      .clk_i   (clk_i),
      .enable_i(issue_valid || !rst_ni),
      .gclk_o  (issue_clk)
  );

  always_ff @(posedge issue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      pair_q <= pair_d;
    end
  end

  // Adder tree
  logic                               tree_valid;
  logic                               tree_clk;
  bae_conv_acc_t [CONV_PER_CYCLE-1:0] sum_d;
  bae_conv_acc_t [CONV_PER_CYCLE-1:0] sum_q;

  always_comb begin
    tree_valid = stage_record(seq_i, TREE_STAGE).valid;
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      sum_d[j] = tree_sum(pair_q[j]);
    end
  end

  bae_clock_gate u_tree_gate (
      .clk_i   (clk_i),
      .enable_i(tree_valid || !rst_ni),
      .gclk_o  (tree_clk)
  );

  always_ff @(posedge tree_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  // ReLU and requantization
  logic                            result_valid;
  logic                            result_clk;
  bae_shift_t                      result_shift;
  bae_act_t   [CONV_PER_CYCLE-1:0] activation_d;
  bae_act_t   [CONV_PER_CYCLE-1:0] activation_q;
  logic       [CONV_PER_CYCLE-1:0] nonzero_d;
  logic       [CONV_PER_CYCLE-1:0] nonzero_q;

  always_comb begin
    result_valid = stage_record(seq_i, RESULT_STAGE).valid;
    result_shift = shift_i[stage_record(seq_i, RESULT_STAGE).bank];
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      activation_d[j] = requantize(sum_q[j], result_shift);
      nonzero_d[j] = |activation_d[j];
    end
  end

  bae_clock_gate u_result_gate (
      .clk_i   (clk_i),
      .enable_i(result_valid || !rst_ni),
      .gclk_o  (result_clk)
  );

  always_ff @(posedge result_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      activation_q <= '0;
      nonzero_q    <= '0;
    end else begin
      activation_q <= activation_d;
      nonzero_q    <= nonzero_d;
    end
  end

  // The dense layer gates hundreds of operands with these flags, so we
  // register them here rather than decode them at the start of its stage.
  assign activation_o = activation_q;
  assign nonzero_o    = nonzero_q;

  // Assertions
  `BAE_ASSERT_INIT(a_parts_fill_positions, PARTS * CONV_PER_CYCLE == POSITIONS)
  `BAE_ASSERT_INIT(a_parts_power_of_two, PARTS == (1 << PART_BITS))
  `BAE_ASSERT_INIT(a_filters_fill_frame, FILTERS * PARTS == WORDS_PER_FRAME)
  `BAE_ASSERT_INIT(a_sum_fits, CONV_ACC_W >= PRODUCT_W + $clog2(TAPS))

  `BAE_ASSERT(a_result_held, !result_valid |=> $stable(activation_o), clk_i, rst_ni)

endmodule
