`include "bae_assert.svh"

// One row of the MAC array: the sum of LEAVES products of an unsigned activation and a signed
// weight, formed in the cycle the weights arrive. With PICK_MULTIPLES set, for activations held
// while the weights step, each weight is offset to w + 32, whose base-4 digits pick multiples 0, a,
// 2a and 3a of its activation. The picks of the whole row are added in one unsigned sum, and a
// single subtraction of 32 times the activation sum gives the signed result. Otherwise the signed
// products go through a balanced tree.
module bae_mac_row
  import bae_pkg::*;
#(
    parameter int unsigned LEAVES = 2,
    parameter int unsigned SUM_W = PRODUCT_W + $clog2(LEAVES),
    parameter bit PICK_MULTIPLES = 1'b1
) (
    input  bae_act_t    [LEAVES-1:0] activation_i,
    input  bae_weight_t [LEAVES-1:0] weight_i,
    output logic signed [ SUM_W-1:0] sum_o
);

  localparam int unsigned DIGITS = WEIGHT_W / 2;
  localparam int unsigned MULTIPLE_W = ACT_W + 2;
  localparam int unsigned TOTAL_W = PRODUCT_W + $clog2(LEAVES);
  localparam int unsigned ACT_SUM_W = ACT_W + $clog2(LEAVES);

  typedef logic [MULTIPLE_W-1:0] multiple_t;
  typedef logic [TOTAL_W-1:0] total_t;

  if (PICK_MULTIPLES) begin : g_digits
    // Picks per leaf and digit. The multiples hold while the activation does, so only the picks
    // move with the weight.
    multiple_t [LEAVES-1:0][DIGITS-1:0] pick;

    for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
      logic      [WEIGHT_W-1:0] offset;
      multiple_t [         3:0] multiple;

      assign offset = {~weight_i[j][WEIGHT_W-1], weight_i[j][WEIGHT_W-2:0]};

      assign multiple[0] = '0;
      assign multiple[1] = multiple_t'(activation_i[j]);
      assign multiple[2] = multiple_t'(activation_i[j]) << 1;
      assign multiple[3] = multiple[1] + multiple[2];

      for (genvar d = 0; d < DIGITS; d++) begin : g_digit
        assign pick[j][d] = multiple[offset[2*d+:2]];
      end
    end

    // Row sum of the picks and of the activations
    total_t                 total;
    logic   [ACT_SUM_W-1:0] activation_sum;

    always_comb begin
      total = '0;
      activation_sum = '0;
      for (int unsigned j = 0; j < LEAVES; j++) begin
        for (int unsigned d = 0; d < DIGITS; d++) begin
          total += total_t'(pick[j][d]) << (2 * d);
        end
        activation_sum += ACT_SUM_W'(activation_i[j]);
      end
    end

    // The difference wraps in SUM_W bits, which hold every signed result
    assign sum_o = SUM_W'(total) - (SUM_W'(activation_sum) << (WEIGHT_W - 1));
  end else begin : g_products
    bae_product_t [LEAVES-1:0] product;

    for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
      assign product[j] = $signed({1'b0, activation_i[j]}) * weight_i[j];
    end

    bae_adder_tree #(
        .LEAVES(LEAVES),
        .LEAF_W(PRODUCT_W),
        .SUM_W (SUM_W)
    ) u_tree (
        .leaf_i(product),
        .sum_o (sum_o)
    );
  end

  // Assertions
  `BAE_ASSERT_INIT(a_leaves, LEAVES > 0)
  `BAE_ASSERT_INIT(a_even_weight, WEIGHT_W % 2 == 0)
  `BAE_ASSERT_INIT(a_sum_fits, SUM_W >= TOTAL_W)

endmodule
