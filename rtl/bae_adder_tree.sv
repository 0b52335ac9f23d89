`include "bae_assert.svh"

// Balanced adder tree of the MAC array: neighbours are added pairwise at every level, and an odd
// last value passes to the next level. Leaves and sum are signed, and every node is SUM_W bits
// wide, so SUM_W must hold the sum.
module bae_adder_tree #(
    parameter int unsigned LEAVES = 2,
    parameter int unsigned LEAF_W = 8,
    parameter int unsigned SUM_W  = LEAF_W + $clog2(LEAVES)
) (
    input  logic        [LEAVES-1:0][LEAF_W-1:0] leaf_i,
    output logic signed [ SUM_W-1:0]             sum_o
);

  typedef logic signed [LEAF_W-1:0] leaf_t;
  typedef logic signed [SUM_W-1:0] node_t;

  function automatic node_t tree_sum(input logic [LEAVES-1:0][LEAF_W-1:0] leaves);
    node_t [LEAVES-1:0] node;
    for (int unsigned i = 0; i < LEAVES; i++) begin
      node[i] = node_t'(leaf_t'(leaves[i]));
    end
    for (int unsigned count = LEAVES; count > 1; count = (count + 1) >> 1) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
    end
    return node[0];
  endfunction

  assign sum_o = tree_sum(leaf_i);

  // Assertions
  `BAE_ASSERT_INIT(a_leaves, LEAVES > 0)
  `BAE_ASSERT_INIT(a_sum_wide, SUM_W >= LEAF_W)

endmodule
