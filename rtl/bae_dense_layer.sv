`include "bae_assert.svh"

// Dense layer of the MAC array. Each cycle it takes the P conv activations of one group and
// multiplies them with the matching weights of every latent, an outer product of P x LATENTS
// multipliers. Per latent the products go through a two-stage adder tree into an accumulator that
// restarts with the first group of a frame, and a group whose activations are all zero is skipped.
// After the eighth group the accumulators are rounded and clamped into the latents, which then hold
// for a whole frame slot. The controls are decoded from the sequencer's next view into triplicated
// registers, one per group of latent rows for the weight select and one per clock gate, so no single
// control net reaches more than about a hundred loads.
module bae_dense_layer
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_next_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [CONV_PER_CYCLE-1:0] activation_i,
    input logic [CONV_PER_CYCLE-1:0] nonzero_i,
    input bae_weight_t [1:0][LATENTS-1:0][CONV_OUTPUTS-1:0] weight_i,
    input bae_shift_t [1:0] shift_i,
    output bae_latent_t [LATENTS-1:0] latent_o,
    output logic upset_o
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
  localparam bae_seq_t RESET_VIEW = '0;

  // Weight row of one latent: a group of P weights for each bank and step
  localparam int unsigned SELECTS = 2 * WORDS_PER_FRAME;
  localparam int unsigned ROW_W = CONV_PER_CYCLE * WEIGHT_W;

  // Latents per clock gate, per restart group and per weight select
  localparam int unsigned GATE_FLOPS = 256;
  localparam int unsigned RESTART_LOADS = 100;
  localparam int unsigned SELECT_LOADS = 100;
  localparam int unsigned ISSUE_ROWS = group_size(LATENTS, PARTIALS * PARTIAL_W, GATE_FLOPS);
  localparam int unsigned TREE_ROWS = group_size(LATENTS, TREE_W, GATE_FLOPS);
  localparam int unsigned ACC_ROWS = group_size(LATENTS, DENSE_ACC_W, GATE_FLOPS);
  localparam int unsigned RESTART_ROWS = group_size(LATENTS, DENSE_ACC_W, RESTART_LOADS);
  localparam int unsigned SELECT_ROWS = group_size(LATENTS, ROW_W, SELECT_LOADS);
  localparam int unsigned ISSUE_GATES = (LATENTS + ISSUE_ROWS - 1) / ISSUE_ROWS;
  localparam int unsigned TREE_GATES = (LATENTS + TREE_ROWS - 1) / TREE_ROWS;
  localparam int unsigned ACC_GATES = (LATENTS + ACC_ROWS - 1) / ACC_ROWS;
  localparam int unsigned RESTARTS = (LATENTS + RESTART_ROWS - 1) / RESTART_ROWS;
  localparam int unsigned SELECT_GROUPS = (LATENTS + SELECT_ROWS - 1) / SELECT_ROWS;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef partial_t [PARTIALS-1:0] partials_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [ROW_W-1:0] row_t;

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

  // Bank and step of the issue stage, one-hot, none for a frame that is not valid
  function automatic logic [SELECTS-1:0] row_select(input bae_seq_t view);
    row_select = '0;
    if (stage_record(view, DENSE_ISSUE_START).valid) begin
      row_select[int'(stage_record(view, DENSE_ISSUE_START).bank)*WORDS_PER_FRAME+
                 int'(stage_step(view, DENSE_ISSUE_START))] = 1'b1;
    end
  endfunction

  function automatic logic latent_load(input bae_seq_t view);
    return stage_record(view, LATENT_STAGE).valid && stage_step(view, LATENT_STAGE) == '0;
  endfunction

  // Current view, rebuilt for the assertions
`ifdef BAE_ASSERTIONS_ON
  bae_seq_t view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= RESET_VIEW;
    end else begin
      view_q <= seq_next_i;
    end
  end

  logic               view_valid;
  logic               view_bank;
  logic [PHASE_W-1:0] view_step;

  assign view_valid = stage_record(view_q, DENSE_ISSUE_START).valid;
  assign view_bank  = stage_record(view_q, DENSE_ISSUE_START).bank;
  assign view_step  = stage_step(view_q, DENSE_ISSUE_START);
`endif

  // Multiplicand isolation, shared by all latents
  logic                          issue_valid_d;
  logic                          issue_valid;
  logic                          operand_mismatch;
  logic     [CONV_PER_CYCLE-1:0] active;
  bae_act_t [CONV_PER_CYCLE-1:0] multiplicand;
  logic                          any_nonzero;
  logic                          issue_live_q;

  assign issue_valid_d = stage_record(seq_next_i, DENSE_ISSUE_START).valid;

  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_record(RESET_VIEW, DENSE_ISSUE_START).valid)
  ) u_issue_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (issue_valid_d),
      .q_o       (issue_valid),
      .mismatch_o(operand_mismatch)
  );

  always_comb begin
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      active[j] = issue_valid && nonzero_i[j];
      multiplicand[j] = active[j] ? activation_i[j] : '0;
    end
  end

  // Live flags of the issue and tree stages. They are datapath state like the
  // sums they mark, so an upset in one spoils at most the frame in flight.
  assign any_nonzero = |nonzero_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_live_q <= 1'b0;
    end else begin
      issue_live_q <= |active;
    end
  end

  // Outer product. Each latent row picks its own weights with the select of its
  // group, and an empty select for a frame that is not valid isolates the
  // weight operands.
  logic         [      SELECTS-1:0]                     row_select_d;
  logic         [SELECT_GROUPS-1:0][       SELECTS-1:0] group_select;
  logic         [SELECT_GROUPS-1:0]                     select_mismatch;
  bae_product_t [      LATENTS-1:0][CONV_PER_CYCLE-1:0] product;

  assign row_select_d = row_select(seq_next_i);

  for (genvar k = 0; k < SELECT_GROUPS; k++) begin : g_select
    bae_tmr_reg #(
        .WIDTH      (SELECTS),
        .RESET_VALUE(row_select(RESET_VIEW))
    ) u_issue_select (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (row_select_d),
        .q_o       (group_select[k]),
        .mismatch_o(select_mismatch[k])
    );

    `BAE_ASSERT(a_select_follows_view, group_select[k] == row_select(view_q), clk_i, rst_ni)
  end

  for (genvar l = 0; l < LATENTS; l++) begin : g_latent
    logic        [       SELECTS-1:0] row_select_q;
    row_t        [       SELECTS-1:0] row_bits;
    row_t                             row_selected;
    bae_weight_t [CONV_PER_CYCLE-1:0] weight_row;

    assign row_select_q = group_select[l/SELECT_ROWS];

    for (genvar s = 0; s < SELECTS; s++) begin : g_group
      localparam int unsigned BANK = s / WORDS_PER_FRAME;
      localparam int unsigned FIRST = (s % WORDS_PER_FRAME) * CONV_PER_CYCLE;
      assign row_bits[s] = weight_i[BANK][l][FIRST+:CONV_PER_CYCLE];
    end

    always_comb begin
      row_selected = '0;
      for (int unsigned s = 0; s < SELECTS; s++) begin
        row_selected |= row_bits[s] & {ROW_W{row_select_q[s]}};
      end
      weight_row = row_selected;
    end

    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_multiplier
      bae_weight_t weight;

      assign weight = nonzero_i[j] ? weight_row[j] : '0;
      assign product[l][j] = $signed({1'b0, multiplicand[j]}) * weight;

      `BAE_ASSERT(a_operands_held,
                  (!nonzero_i[j] && $past(!nonzero_i[j])) |-> $stable({multiplicand[j], weight}),
                  clk_i, rst_ni)
      `BAE_ASSERT(a_operands_idle,
                  (!view_valid || !nonzero_i[j]) |-> {multiplicand[j], weight} == '0, clk_i, rst_ni)
      `BAE_ASSERT(a_operands_follow_view,
                  (view_valid && nonzero_i[j]) |-> multiplicand[j] == activation_i[j] &&
                      weight == weight_i[view_bank][l][int'(view_step)*CONV_PER_CYCLE+j],
                  clk_i, rst_ni)
    end
  end

  // Products and first adder levels
  partials_t [    LATENTS-1:0] partial_d;
  partials_t [    LATENTS-1:0] partial_q;
  logic      [ISSUE_GATES-1:0] issue_mismatch;

  always_comb begin
    for (int unsigned l = 0; l < LATENTS; l++) begin
      partial_d[l] = first_levels(product[l]);
    end
  end

  for (genvar k = 0; k < ISSUE_GATES; k++) begin : g_issue_gate
    localparam int unsigned FIRST = k * ISSUE_ROWS;
    localparam int unsigned COUNT = group_count(k, ISSUE_ROWS, LATENTS);

    // Read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    logic enable;
    // verilator lint_on UNUSEDSIGNAL

    bae_gated_group #(
        .WIDTH       (COUNT * $bits(partials_t)),
        .ENABLE_RESET(stage_record(RESET_VIEW, DENSE_ISSUE_START).valid)
    ) u_issue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (issue_valid_d),
        .condition_i(any_nonzero),
        .d_i        (partial_d[FIRST+:COUNT]),
        .q_o        (partial_q[FIRST+:COUNT]),
        .enable_o   (enable),
        // verilator lint_off PINCONNECTEMPTY
        // verilator lint_off PINCONNECTEMPTY
      .live_o     (),
      // verilator lint_on PINCONNECTEMPTY
        // verilator lint_on PINCONNECTEMPTY
        .mismatch_o (issue_mismatch[k])
    );

    `BAE_ASSERT(a_enable_follows_view, enable == view_valid, clk_i, rst_ni)
  end

  // Rest of the tree
  logic                   tree_valid_d;
  tree_t [   LATENTS-1:0] sum_d;
  tree_t [   LATENTS-1:0] sum_q;
  logic  [   LATENTS-1:0] tree_live;
  logic  [TREE_GATES-1:0] tree_mismatch;

  assign tree_valid_d = stage_record(seq_next_i, TREE_STAGE).valid;

  always_comb begin
    for (int unsigned l = 0; l < LATENTS; l++) begin
      sum_d[l] = tree_sum(partial_q[l]);
    end
  end

  for (genvar k = 0; k < TREE_GATES; k++) begin : g_tree_gate
    localparam int unsigned FIRST = k * TREE_ROWS;
    localparam int unsigned COUNT = group_count(k, TREE_ROWS, LATENTS);

    // Read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    logic enable;
    // verilator lint_on UNUSEDSIGNAL
    logic live_q;

    bae_gated_group #(
        .WIDTH       (COUNT * $bits(tree_t)),
        .ENABLE_RESET(stage_record(RESET_VIEW, TREE_STAGE).valid),
        .LIVE_FLAG   (1'b1)
    ) u_tree (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (tree_valid_d),
        .condition_i(issue_live_q),
        .d_i        (sum_d[FIRST+:COUNT]),
        .q_o        (sum_q[FIRST+:COUNT]),
        .enable_o   (enable),
        .live_o     (live_q),
        .mismatch_o (tree_mismatch[k])
    );

    assign tree_live[FIRST+:COUNT] = {COUNT{live_q}};

    `BAE_ASSERT(a_enable_follows_view, enable == stage_record(view_q, TREE_STAGE).valid, clk_i,
                rst_ni)
  end

  // Accumulators, restarted by the first group
  logic                           acc_valid_d;
  logic                           restart_d;
  logic           [  LATENTS-1:0] restart;
  bae_dense_acc_t [  LATENTS-1:0] acc_d;
  bae_dense_acc_t [  LATENTS-1:0] acc_q;
  logic           [ RESTARTS-1:0] restart_mismatch;
  logic           [ACC_GATES-1:0] acc_mismatch;

  assign acc_valid_d = stage_record(seq_next_i, ACC_STAGE).valid;
  assign restart_d   = stage_step(seq_next_i, ACC_STAGE) == '0;

  for (genvar k = 0; k < RESTARTS; k++) begin : g_acc_restart
    localparam int unsigned FIRST = k * RESTART_ROWS;
    localparam int unsigned COUNT = group_count(k, RESTART_ROWS, LATENTS);

    logic restart_q;

    bae_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(stage_step(RESET_VIEW, ACC_STAGE) == '0)
    ) u_acc_restart (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (restart_d),
        .q_o       (restart_q),
        .mismatch_o(restart_mismatch[k])
    );

    assign restart[FIRST+:COUNT] = {COUNT{restart_q}};

    `BAE_ASSERT(a_restart_follows_view, restart_q == (stage_step(view_q, ACC_STAGE) == '0), clk_i,
                rst_ni)
  end

  always_comb begin
    for (int unsigned l = 0; l < LATENTS; l++) begin
      acc_d[l] = (restart[l] ? '0 : acc_q[l]) + (tree_live[l] ? bae_dense_acc_t'(sum_q[l]) : '0);
    end
  end

  for (genvar k = 0; k < ACC_GATES; k++) begin : g_acc_gate
    localparam int unsigned FIRST = k * ACC_ROWS;
    localparam int unsigned COUNT = group_count(k, ACC_ROWS, LATENTS);

    // Read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    logic enable;
    // verilator lint_on UNUSEDSIGNAL

    // A restart always loads, because the accumulator may hold the last frame
    bae_gated_group #(
        .WIDTH       (COUNT * $bits(bae_dense_acc_t)),
        .ENABLE_RESET(stage_record(RESET_VIEW, ACC_STAGE).valid)
    ) u_acc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (acc_valid_d),
        .condition_i(restart[FIRST] || (|tree_live[FIRST+:COUNT])),
        .d_i        (acc_d[FIRST+:COUNT]),
        .q_o        (acc_q[FIRST+:COUNT]),
        .enable_o   (enable),
        // verilator lint_off PINCONNECTEMPTY
        // verilator lint_off PINCONNECTEMPTY
      .live_o     (),
      // verilator lint_on PINCONNECTEMPTY
        // verilator lint_on PINCONNECTEMPTY
        .mismatch_o (acc_mismatch[k])
    );

    `BAE_ASSERT(a_enable_follows_view, enable == stage_record(view_q, ACC_STAGE).valid, clk_i,
                rst_ni)
  end

  // Latent requantization, once per frame
  logic                      latent_load_d;
  // verilator lint_off UNUSEDSIGNAL
  logic                      latent_load_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                      latent_bank_d;
  logic                      latent_bank_q;
  logic        [        1:0] latent_mismatch;
  bae_shift_t                latent_shift;
  bae_latent_t [LATENTS-1:0] latent_d;
  bae_latent_t [LATENTS-1:0] latent_q;

  assign latent_load_d = latent_load(seq_next_i);
  assign latent_bank_d = stage_record(seq_next_i, LATENT_STAGE).bank;

  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_record(RESET_VIEW, LATENT_STAGE).bank)
  ) u_latent_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (latent_bank_d),
      .q_o       (latent_bank_q),
      .mismatch_o(latent_mismatch[1])
  );

  always_comb begin
    latent_shift = shift_i[latent_bank_q];
    for (int unsigned l = 0; l < LATENTS; l++) begin
      latent_d[l] = requantize(acc_q[l], latent_shift);
    end
  end

  bae_gated_group #(
      .WIDTH       ($bits(latent_q)),
      .ENABLE_RESET(latent_load(RESET_VIEW))
  ) u_latent (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_d_i (latent_load_d),
      .condition_i(1'b1),
      .d_i        (latent_d),
      .q_o        (latent_q),
      .enable_o   (latent_load_q),
      // verilator lint_off PINCONNECTEMPTY
      .live_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .mismatch_o (latent_mismatch[0])
  );

  assign latent_o = latent_q;
  assign upset_o = operand_mismatch || (|select_mismatch) || (|issue_mismatch) ||
      (|tree_mismatch) || (|restart_mismatch) || (|acc_mismatch) || (|latent_mismatch);

  // Assertions
  `BAE_ASSERT_INIT(a_partials_fit, PARTIAL_W <= TREE_W)
  `BAE_ASSERT_INIT(a_sum_fits, DENSE_ACC_W >= PRODUCT_W + $clog2(CONV_OUTPUTS))
  `BAE_ASSERT_INIT(a_latents_after_last_group, LATENT_READY == DENSE_ACC_START + WORDS_PER_FRAME)
  `BAE_ASSERT_INIT(a_issue_gates_small, ISSUE_ROWS * PARTIALS * PARTIAL_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_tree_gates_small, TREE_ROWS * TREE_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_acc_gates_small, ACC_ROWS * DENSE_ACC_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_latent_gate_small, LATENTS * LATENT_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_reset_view_idle, row_select(RESET_VIEW) == '0 && !latent_load(RESET_VIEW))

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_flag
    `BAE_ASSERT(a_nonzero_flag, nonzero_i[j] == |activation_i[j], clk_i, rst_ni)
  end

  `BAE_ASSERT(a_latent_held, !latent_load_q |=> $stable(latent_o), clk_i, rst_ni)
  `BAE_ASSERT(a_skipped_cycle_zero, !(|active) |-> partial_d == '0, clk_i, rst_ni)

  // Each control holds the decode of the current view
  `BAE_ASSERT(a_valid_follows_view, issue_valid == view_valid, clk_i, rst_ni)
  `BAE_ASSERT(a_latent_follows_view, latent_load_q == latent_load(view_q
              ) && latent_bank_q == stage_record(view_q, LATENT_STAGE).bank, clk_i, rst_ni)

endmodule
