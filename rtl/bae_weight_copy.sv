// One copy of one scrub segment, behind a clock gate of its own. The segment
// builds three of these and each stays a separate hierarchy, so synthesis can
// merge neither the copies nor their gates. An upset in one gate then leaves
// at most one stale copy, which the voter outvotes.
`include "bae_assert.svh"

(* keep_hierarchy *)
module bae_weight_copy #(
    parameter int unsigned ITEM_W = bae_pkg::ITEM_W,
    parameter int unsigned ITEM_COUNT = bae_pkg::ITEMS_PER_SEGMENT,
    parameter logic [ITEM_COUNT-1:0][ITEM_W-1:0] ITEM_MASK = '1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              enable_i,
    input  logic [ITEM_COUNT-1:0][ITEM_W-1:0] d_i,
    output logic [ITEM_COUNT-1:0][ITEM_W-1:0] q_o
);

  logic                              gated_clock;
  logic [ITEM_COUNT-1:0][ITEM_W-1:0] item_q;

  bae_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .gclk_o  (gated_clock)
  );

  // The mask loads zero into the bits an item does not have (the top of a
  // calibration shift, slots past the last item), so synthesis drops them.
  always_ff @(posedge gated_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q <= '0;
    end else begin
      item_q <= d_i & ITEM_MASK;
    end
  end

  assign q_o = item_q;

  // Assertions
  `BAE_ASSERT(a_unstored_bits_clear, (item_q & ~ITEM_MASK) == '0, clk_i, rst_ni)

endmodule
