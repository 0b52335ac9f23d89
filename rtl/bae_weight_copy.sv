// One copy of one scrub segment, behind a clock gate of its own. The store
// builds three of these per segment and each stays a separate hierarchy, so
// synthesis can merge neither the copies nor their gates. An upset in one
// gate then leaves at most one stale copy, which the voter outvotes.
`include "bae_assert.svh"

(* keep_hierarchy *)
module bae_weight_copy
  import bae_pkg::*;
#(
    parameter int unsigned FIRST_ITEM = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              enable_i,
    input  bae_item_t [ITEMS_PER_SEGMENT-1:0] d_i,
    output bae_item_t [ITEMS_PER_SEGMENT-1:0] q_o
);

  logic                              gated_clock;
  logic                              clock_enable;
  bae_item_t [ITEMS_PER_SEGMENT-1:0] item_q;

  // The gate also opens during reset. In silicon the reset alone clears the
  // items; the clock lets a simulation that starts with the reset already low
  // clear them too.
  assign clock_enable = enable_i || !rst_ni;

  bae_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(clock_enable),
      .gclk_o  (gated_clock)
  );

  // The mask loads zero into the bits an item does not have (the top of a
  // calibration shift, slots past the last item), so synthesis drops them.
  always_ff @(posedge gated_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q <= '0;
    end else begin
      for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
        item_q[i] <= item_mask(bae_item_addr_t'(FIRST_ITEM + i), 8'(d_i[i]));
      end
    end
  end

  assign q_o = item_q;

  // Assertions
  function automatic logic unstored_bits_clear(input bae_item_t [ITEMS_PER_SEGMENT-1:0] items);
    for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
      if (items[i] != item_mask(bae_item_addr_t'(FIRST_ITEM + i), 8'(items[i]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `BAE_ASSERT_INIT(SegmentInAddressRange, FIRST_ITEM + ITEMS_PER_SEGMENT <= 2 ** ITEM_ADDR_W)
  `BAE_ASSERT(UnstoredBitsClear, unstored_bits_clear(item_q), clk_i, rst_ni)

endmodule
