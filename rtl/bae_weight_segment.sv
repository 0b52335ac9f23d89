// One scrub segment of a weight bank: three copies of its items, each behind
// a clock gate of its own, read through a majority voter. The segment is
// clocked when one of its items is written or when the scrubber visits it
// while any copy disagrees, and every copy then loads the voted items with the
// written item replaced. ITEM_MASK gives the bits that each item stores, and
// the item width and count default to those of the weight store. Each copy
// takes its clock from copy_clk_i, the core clock or a group gate's output.
`include "bae_assert.svh"

module bae_weight_segment #(
    parameter int unsigned ITEM_W = bae_pkg::ITEM_W,
    parameter int unsigned ITEM_COUNT = bae_pkg::ITEMS_PER_SEGMENT,
    parameter logic [ITEM_COUNT-1:0][ITEM_W-1:0] ITEM_MASK = '1,
    localparam int unsigned COPIES = 3
) (
    input  logic                              clk_i,
    input  logic [    COPIES-1:0]             copy_clk_i,
    input  logic                              rst_ni,
    input  logic [ITEM_COUNT-1:0]             write_i,
    input  logic [    ITEM_W-1:0]             write_data_i,
    input  logic                              scrub_i,
    output logic [ITEM_COUNT-1:0][ITEM_W-1:0] voted_o,
    output logic                              upset_o
);

  logic [ITEM_COUNT-1:0][ITEM_W-1:0] copy_q       [COPIES];
  logic [ITEM_COUNT-1:0][ITEM_W-1:0] segment_d;
  logic                              mismatch;
  logic                              clock_enable;

  // Voter and mismatch
  assign voted_o  = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[2] & copy_q[0]);
  assign mismatch = |((copy_q[0] ^ copy_q[1]) | (copy_q[1] ^ copy_q[2]));

  // Write select
  for (genvar i = 0; i < ITEM_COUNT; i++) begin : g_item
    assign segment_d[i] = write_i[i] ? write_data_i : voted_o[i];
  end

  // Segment clock enable
  assign clock_enable = |write_i || (scrub_i && mismatch);
  assign upset_o = clock_enable && mismatch;

  // Copies
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    bae_weight_copy #(
        .ITEM_W    (ITEM_W),
        .ITEM_COUNT(ITEM_COUNT),
        .ITEM_MASK (ITEM_MASK)
    ) u_copy (
        .clk_i   (copy_clk_i[c]),
        .rst_ni  (rst_ni),
        .enable_i(clock_enable),
        .d_i     (segment_d),
        .q_o     (copy_q[c])
    );
  end

  // Assertions
  `BAE_ASSERT(a_one_item_written, $onehot0(write_i), clk_i, rst_ni)
  `BAE_ASSERT(a_voted_items_stored, (voted_o & ~ITEM_MASK) == '0, clk_i, rst_ni)

endmodule
