// Each tree compares the three nodes on its path, one level per cycle. The
// root compares in the first level stage on the features in the receiver,
// which are also copied into feature_q there, and every later level selects
// its node with the path bits registered so far and compares on feature_q.
// The decision of the last level picks the leaf combinationally, for the
// score unit's sum stage in the same cycle. Each level's registers load once
// per frame behind the gate of its strobe.
`include "bae_assert.svh"

module bae_tree_evaluator
  import bae_classifier_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // The score stage fields are not read
    // verilator lint_off UNUSEDSIGNAL
    input  bae_stage_t                    stage_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bae_feature_t   [FEATURES-1:0] feature_i,
    input  bae_tree_bank_t [   BANKS-1:0] bank_i,
    output bae_leaf_t      [   TREES-1:0] leaf_o
);

  localparam int unsigned INDEXED = 2 ** INDEX_W;
  localparam int unsigned PATH_W = DEPTH - 1;
  localparam int unsigned LAST_LEVEL = DEPTH - 1;

  typedef logic [PATH_W-1:0] path_t;

  // Features by index, zero past the last feature
  function automatic bae_feature_t indexed(input bae_feature_t [FEATURES-1:0] feature,
                                           input bae_feature_index_t index);
    bae_feature_t [INDEXED-1:0] by_index;
    by_index = '0;
    for (int f = 0; f < FEATURES; f++) begin
      by_index[f] = feature[f];
    end
    return by_index[index];
  endfunction

  // Node n goes right when its feature is greater than its threshold
  function automatic logic goes_right(input bae_feature_t [FEATURES-1:0] feature,
                                      input bae_node_t node);
    return indexed(feature, node.index) > node.threshold;
  endfunction

  bae_feature_t [FEATURES-1:0]            feature_q;
  path_t        [   TREES-1:0]            path_q;
  logic         [   TREES-1:0][DEPTH-1:0] decision;
  logic         [  PATH_W-1:0]            level_clock;

  // Level compares. Level l of a tree compares node 2^l - 1 + p, where p is
  // the value of the l path bits above it, root first.
  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      decision[t][0] = goes_right(feature_i, bank_i[stage_i.level_bank[0]].tree[t].node[0]);
      for (int level = 1; level < DEPTH; level++) begin
        int unsigned node;
        node = 0;
        for (int above = 0; above < level; above++) begin
          node = 2 * node + 1 + int'(path_q[t][above]);
        end
        decision[t][level] =
            goes_right(feature_q, bank_i[stage_i.level_bank[level]].tree[t].node[node]);
      end
    end
  end

  // Path registers, one gate per level, with the held features on the root's
  for (genvar level = 0; level < PATH_W; level++) begin : g_level
    logic [TREES-1:0] bit_q;

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(stage_i.level_load[level]),
        .gclk_o  (level_clock[level])
    );

    always_ff @(posedge level_clock[level] or negedge rst_ni) begin
      if (!rst_ni) begin
        bit_q <= '0;
      end else begin
        for (int t = 0; t < TREES; t++) begin
          bit_q[t] <= decision[t][level];
        end
      end
    end

    for (genvar t = 0; t < TREES; t++) begin : g_tree
      assign path_q[t][level] = bit_q[t];
    end
  end

  always_ff @(posedge level_clock[0] or negedge rst_ni) begin
    if (!rst_ni) begin
      feature_q <= '0;
    end else begin
      feature_q <= feature_i;
    end
  end

  // Leaf select, the root's decision in the top bit
  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      bae_leaf_index_t leaf_index;
      for (int level = 0; level < PATH_W; level++) begin
        leaf_index[DEPTH-1-level] = path_q[t][level];
      end
      leaf_index[0] = decision[t][LAST_LEVEL];
      leaf_o[t] = bank_i[stage_i.level_bank[LAST_LEVEL]].tree[t].leaf[leaf_index];
    end
  end

  // Assertions. Each holds from any voted state of the sequencer, and the
  // root's strobe spacing, which does not, is checked by the recovery proof
  // for the frames it covers.
  `BAE_ASSERT(a_features_held, stage_i.level_load[0] |=> feature_q == $past(feature_i), clk_i,
              rst_ni)
  for (genvar level = 1; level < DEPTH; level++) begin : g_level_check
    `BAE_ASSERT(a_level_follows,
                stage_i.level_load[level-1] |=> stage_i.level_load[level] &&
                stage_i.level_bank[level] == $past(
                    stage_i.level_bank[level-1]
                ),
                clk_i, rst_ni)
  end

endmodule
