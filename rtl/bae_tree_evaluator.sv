// Every node of every tree compares its feature with its threshold in the
// node stage, and the decisions are registered once per frame behind one
// clock gate. The feature multiplexer of a node is selected by the stored
// index of the frame's bank, which only changes with the bank. In the sum
// stage the three decisions on each tree's path pick its leaf.
`include "bae_assert.svh"

module bae_tree_evaluator
  import bae_classifier_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the node and sum stage fields are read
    // verilator lint_off UNUSEDSIGNAL
    input  bae_stage_t                    stage_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bae_feature_t   [FEATURES-1:0] feature_i,
    input  bae_tree_bank_t [   BANKS-1:0] bank_i,
    output bae_leaf_t      [   TREES-1:0] leaf_o
);

  localparam int unsigned INDEXED = 2 ** INDEX_W;

  bae_feature_t [INDEXED-1:0]            indexed;
  logic         [  TREES-1:0][NODES-1:0] decision;
  logic         [  TREES-1:0][NODES-1:0] decision_q;
  logic                                  node_clock;

  // Features by index, zero past the last feature
  always_comb begin
    indexed = '0;
    for (int f = 0; f < FEATURES; f++) begin
      indexed[f] = feature_i[f];
    end
  end

  // Node comparisons
  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      for (int n = 0; n < NODES; n++) begin
        bae_node_t node;
        node = bank_i[stage_i.node_bank].tree[t].node[n];
        decision[t][n] = indexed[node.index] > node.threshold;
      end
    end
  end

  bae_clock_gate u_node_gate (
      .clk_i   (clk_i),
      .enable_i(stage_i.node_load),
      .gclk_o  (node_clock)
  );

  always_ff @(posedge node_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q <= decision;
    end
  end

  // Path and leaf select
  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      bae_leaf_index_t leaf_index;
      int unsigned     node;

      node = 0;
      for (int level = 0; level < DEPTH; level++) begin
        leaf_index[DEPTH-1-level] = decision_q[t][node];
        node = 2 * node + 1 + int'(decision_q[t][node]);
      end
      leaf_o[t] = bank_i[stage_i.sum_bank].tree[t].leaf[leaf_index];
    end
  end

  // Assertions
  `BAE_ASSERT(a_node_load_once_per_frame,
              stage_i.node_load |=> !stage_i.node_load [* bae_pkg::WORDS_PER_FRAME - 1], clk_i,
              rst_ni)
  `BAE_ASSERT(a_sum_follows_node, stage_i.node_load |=> stage_i.sum_load, clk_i, rst_ni)
  `BAE_ASSERT(a_sum_bank_of_node,
              stage_i.node_load |=> stage_i.sum_bank == $past(stage_i.node_bank), clk_i, rst_ni)

endmodule
