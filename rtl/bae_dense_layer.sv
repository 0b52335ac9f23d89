`include "bae_assert.svh"

// Dense layer of the MAC array. Each cycle it takes the P conv activations of one group and
// multiplies them with the matching weights of every latent, an outer product of P x LATENTS
// multipliers. Per latent the products go through a two-stage adder tree into an accumulator that
// restarts with the first group of a frame. After the eighth group the accumulators are rounded and
// clamped into the latents, which then hold for a whole frame slot.
module bae_dense_layer
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [CONV_PER_CYCLE-1:0] activation_i,
    input logic [CONV_PER_CYCLE-1:0] nonzero_i,
    input bae_weight_t [1:0][LATENTS-1:0][CONV_OUTPUTS-1:0] weight_i,
    input bae_shift_t [1:0] shift_i,
    output bae_latent_t [LATENTS-1:0] latent_o
);

  // Tree shape
  localparam int unsigned TREE_LEVELS = $clog2(CONV_PER_CYCLE);
  localparam int unsigned FIRST_LEVELS = (TREE_LEVELS < 2) ? TREE_LEVELS : 2;
  localparam int unsigned PARTIALS = (CONV_PER_CYCLE + (1 << FIRST_LEVELS) - 1) >> FIRST_LEVELS;
  localparam int unsigned PARTIAL_W = PRODUCT_W + FIRST_LEVELS;
  localparam int unsigned TREE_W = PRODUCT_W + TREE_LEVELS;
  localparam int unsigned ROUND_W = DENSE_ACC_W + 1;
  localparam int LATENT_MAX = 2 ** (LATENT_W - 1) - 1;
  localparam int LATENT_MIN = -(2 ** (LATENT_W - 1));
  localparam int unsigned TREE_STAGE = DENSE_ISSUE_START + 1;
  localparam int unsigned ACC_STAGE = DENSE_ACC_START - 1;
  localparam int unsigned LATENT_STAGE = LATENT_READY - 1;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef partial_t [PARTIALS-1:0] partials_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef bae_weight_t [LATENTS-1:0][WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] weight_groups_t;

  // First levels of the balanced tree, neighbours added pairwise
  function automatic partials_t first_levels(input bae_product_t [CONV_PER_CYCLE-1:0] products);
    partial_t [CONV_PER_CYCLE-1:0] node;
    int unsigned count;
    for (int unsigned i = 0; i < CONV_PER_CYCLE; i++) begin
      node[i] = partial_t'(products[i]);
    end
    count = CONV_PER_CYCLE;
    for (int unsigned level = 0; level < FIRST_LEVELS; level++) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
      count = (count + 1) >> 1;
    end
    return node[PARTIALS-1:0];
  endfunction

  function automatic tree_t tree_sum(input partials_t partials);
    tree_t [PARTIALS-1:0] node;
    for (int unsigned i = 0; i < PARTIALS; i++) begin
      node[i] = tree_t'(partials[i]);
    end
    for (int unsigned count = PARTIALS; count > 1; count = (count + 1) >> 1) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
    end
    return node[0];
  endfunction

  // As in the conv layer, shifting by s - 1, adding one and shifting once
  // more gives floor((acc + 2^(s-1)) / 2^s) with a single spare bit.
  function automatic bae_latent_t requantize(input bae_dense_acc_t sum, input bae_shift_t shift);
    round_t rounded;
    if (shift == '0) begin
      rounded = round_t'(sum);
    end else begin
      rounded = ((round_t'(sum) >>> (shift - 1'b1)) + round_t'(1)) >>> 1;
    end
    if (rounded > round_t'(LATENT_MAX)) return bae_latent_t'(LATENT_MAX);
    if (rounded < round_t'(LATENT_MIN)) return bae_latent_t'(LATENT_MIN);
    return rounded[LATENT_W-1:0];
  endfunction

  // Issue controls
  logic                                                    issue_valid;
  logic           [       PHASE_W-1:0]                     issue_step;
  weight_groups_t                                          issue_weights;
  bae_weight_t    [       LATENTS-1:0][CONV_PER_CYCLE-1:0] weight_row;
  logic           [CONV_PER_CYCLE-1:0]                     active;
  bae_act_t       [CONV_PER_CYCLE-1:0]                     multiplicand;

  always_comb begin
    issue_valid   = stage_record(seq_i, DENSE_ISSUE_START).valid;
    issue_step    = stage_step(seq_i, DENSE_ISSUE_START);
    issue_weights = weight_groups_t'(weight_i[stage_record(seq_i, DENSE_ISSUE_START).bank]);
    for (int unsigned l = 0; l < LATENTS; l++) begin
      weight_row[l] = issue_weights[l][issue_step];
    end
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      active[j] = issue_valid && nonzero_i[j];
      multiplicand[j] = active[j] ? activation_i[j] : '0;
    end
  end

  // Outer product with operand isolation, also for frames that are not valid
  bae_product_t [LATENTS-1:0][CONV_PER_CYCLE-1:0] product;

  for (genvar l = 0; l < LATENTS; l++) begin : g_latent
    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_multiplier
      bae_weight_t weight;

      assign weight = active[j] ? weight_row[l][j] : '0;
      assign product[l][j] = active[j] ? $signed(
          {1'b0, multiplicand[j]}
      ) * weight : bae_product_t'(0);

      `BAE_ASSERT(a_operands_held,
                  (!nonzero_i[j] && $past(!nonzero_i[j])) |-> $stable({multiplicand[j], weight}),
                  clk_i, rst_ni)
      `BAE_ASSERT(a_operands_idle,
                  (!issue_valid || !nonzero_i[j]) |-> {multiplicand[j], weight} == '0, clk_i,
                  rst_ni)
    end
  end

  // Products and first adder levels
  logic                    issue_clk;
  partials_t [LATENTS-1:0] partial_d;
  partials_t [LATENTS-1:0] partial_q;

  always_comb begin
    for (int unsigned l = 0; l < LATENTS; l++) begin
      partial_d[l] = first_levels(product[l]);
    end
  end

  bae_clock_gate u_issue_gate (
      .clk_i   (clk_i),
      .enable_i(issue_valid || !rst_ni),
      .gclk_o  (issue_clk)
  );

  always_ff @(posedge issue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      partial_q <= partial_d;
    end
  end

  // Rest of the tree
  logic                tree_valid;
  logic                tree_clk;
  tree_t [LATENTS-1:0] sum_d;
  tree_t [LATENTS-1:0] sum_q;

  always_comb begin
    tree_valid = stage_record(seq_i, TREE_STAGE).valid;
    for (int unsigned l = 0; l < LATENTS; l++) begin
      sum_d[l] = tree_sum(partial_q[l]);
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

  // Accumulators, cleared by the first group
  logic                         acc_valid;
  logic           [PHASE_W-1:0] acc_step;
  logic                         acc_clk;
  bae_dense_acc_t [LATENTS-1:0] acc_d;
  bae_dense_acc_t [LATENTS-1:0] acc_q;

  always_comb begin
    acc_valid = stage_record(seq_i, ACC_STAGE).valid;
    acc_step  = stage_step(seq_i, ACC_STAGE);
    for (int unsigned l = 0; l < LATENTS; l++) begin
      acc_d[l] = ((acc_step == '0) ? '0 : acc_q[l]) + bae_dense_acc_t'(sum_q[l]);
    end
  end

  bae_clock_gate u_acc_gate (
      .clk_i   (clk_i),
      .enable_i(acc_valid || !rst_ni),
      .gclk_o  (acc_clk)
  );

  always_ff @(posedge acc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  // Latent requantization, once per frame
  logic                      latent_load;
  logic                      latent_clk;
  bae_shift_t                latent_shift;
  bae_latent_t [LATENTS-1:0] latent_d;
  bae_latent_t [LATENTS-1:0] latent_q;

  always_comb begin
    latent_load = stage_record(seq_i, LATENT_STAGE).valid &&
        (stage_step(seq_i, LATENT_STAGE) == '0);
    latent_shift = shift_i[stage_record(seq_i, LATENT_STAGE).bank];
    for (int unsigned l = 0; l < LATENTS; l++) begin
      latent_d[l] = requantize(acc_q[l], latent_shift);
    end
  end

  bae_clock_gate u_latent_gate (
      .clk_i   (clk_i),
      .enable_i(latent_load || !rst_ni),
      .gclk_o  (latent_clk)
  );

  always_ff @(posedge latent_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      latent_q <= '0;
    end else begin
      latent_q <= latent_d;
    end
  end

  assign latent_o = latent_q;

  // Assertions
  `BAE_ASSERT_INIT(a_partials_fit, PARTIAL_W <= TREE_W)
  `BAE_ASSERT_INIT(a_sum_fits, DENSE_ACC_W >= PRODUCT_W + $clog2(CONV_OUTPUTS))
  `BAE_ASSERT_INIT(a_latents_after_last_group, LATENT_READY == DENSE_ACC_START + WORDS_PER_FRAME)

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_flag
    `BAE_ASSERT(a_nonzero_flag, nonzero_i[j] == |activation_i[j], clk_i, rst_ni)
  end

  `BAE_ASSERT(a_latent_held, !latent_load |=> $stable(latent_o), clk_i, rst_ni)

endmodule
