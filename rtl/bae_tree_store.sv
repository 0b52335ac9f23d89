// Two classifier banks of byte items, each cut into 32 scrub segments of
// three voted copies, built from the weight store's segment. Counting from the
// release of reset, the scrubber visits segment c mod 32 of both banks in
// cycle c, so a flipped copy is rewritten with the voted value within 32
// cycles. Writes arrive already checked against the banks in use by the
// register file.
`include "bae_assert.svh"

module bae_tree_store
  import bae_classifier_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  bae_tree_write_t             tree_write_i,
    input  logic                        read_bank_i,
    input  bae_tree_item_t              read_item_i,
    output logic            [      7:0] read_data_o,
    output bae_tree_bank_t  [BANKS-1:0] bank_o,
    output logic                        upset_o
);

  localparam int unsigned ITEM_W = 8;
  localparam int unsigned SEGMENT_ITEMS = ITEMS_PER_SCRUB_SEGMENT;
  localparam int unsigned SLOTS = SCRUB_SEGMENTS * SEGMENT_ITEMS;

  typedef logic [ITEM_W-1:0] item_t;
  typedef item_t [SEGMENT_ITEMS-1:0] segment_items_t;

  logic  [SCRUB_SEGMENT_W-1:0]                                        scrub_segment;
  logic  [ SCRUB_SEGMENTS-1:0]                                        scrub_visit;
  logic                                                               pointer_upset;
  logic  [          BANKS-1:0][SCRUB_SEGMENTS-1:0][SEGMENT_ITEMS-1:0] item_written;
  item_t [          BANKS-1:0][         SLOTS-1:0]                    voted;
  logic  [          BANKS-1:0][SCRUB_SEGMENTS-1:0]                    segment_upset;

  // Bits stored by the items of the segment starting at first_item
  function automatic segment_items_t segment_mask(input int unsigned first_item);
    for (int i = 0; i < SEGMENT_ITEMS; i++) begin
      if (first_item + i < BANK_ITEMS) begin
        segment_mask[i] = item_t'((1 << item_width(first_item + i)) - 1);
      end else begin
        segment_mask[i] = '0;
      end
    end
  endfunction

  // Scrub pointer
  bae_tmr_reg #(
      .WIDTH(SCRUB_SEGMENT_W)
  ) u_scrub_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scrub_segment + SCRUB_SEGMENT_W'(1)),
      .q_o       (scrub_segment),
      .mismatch_o(pointer_upset)
  );

  // Write, scrub and read selection
  bae_store_access #(
      .ITEM_W       (ITEM_W),
      .BANKS        (BANKS),
      .SEGMENTS     (SCRUB_SEGMENTS),
      .SEGMENT_ITEMS(SEGMENT_ITEMS),
      .ITEMS        (BANK_ITEMS),
      .ADDR_W       (BANK_ITEM_ADDR_W)
  ) u_access (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (tree_write_i.valid),
      .write_bank_i   (tree_write_i.bank),
      .write_item_i   (tree_write_i.item),
      .scrub_segment_i(scrub_segment),
      .read_bank_i    (read_bank_i),
      .read_item_i    (read_item_i),
      .voted_i        (voted),
      .scrub_visit_o  (scrub_visit),
      .item_written_o (item_written),
      .read_data_o    (read_data_o)
  );

  // Segments
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SCRUB_SEGMENTS; s++) begin : g_segment
      localparam int unsigned FIRST_ITEM = s * SEGMENT_ITEMS;

      bae_weight_segment #(
          .ITEM_W    (ITEM_W),
          .ITEM_COUNT(SEGMENT_ITEMS),
          .ITEM_MASK (segment_mask(FIRST_ITEM))
      ) u_segment (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .write_i     (item_written[b][s]),
          .write_data_i(tree_write_i.data),
          .scrub_i     (scrub_visit[s]),
          .voted_o     (voted[b][FIRST_ITEM+:SEGMENT_ITEMS]),
          .upset_o     (segment_upset[b][s])
      );
    end
  end

  // Corrections
  assign upset_o = |segment_upset || pointer_upset;

  // Bank contents in datapath layout
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < TREES; t++) begin
        for (int n = 0; n < NODES; n++) begin
          bank_o[b].tree[t].node[n].index = voted[b][item_node_index(t, n)][INDEX_W-1:0];
          bank_o[b].tree[t].node[n].threshold = voted[b][item_node_threshold(t, n)];
        end

        for (int l = 0; l < LEAVES; l++) begin
          bank_o[b].tree[t].leaf[l] = voted[b][item_leaf(t, l)];
        end
      end

      bank_o[b].bias = {voted[b][ITEM_BIAS_HIGH], voted[b][ITEM_BIAS_LOW]};
      bank_o[b].threshold = {voted[b][ITEM_THRESHOLD_HIGH], voted[b][ITEM_THRESHOLD_LOW]};
    end
  end

  // Assertions
`ifdef BAE_ASSERTIONS_ON
  logic [7:0] read_stored;

  assign read_stored = 8'((1 << item_width(int'(read_item_i))) - 1);
`endif

  `BAE_ASSERT(ReadbackStoredBits, (read_data_o & ~read_stored) == '0, clk_i, rst_ni)
  `BAE_ASSERT(PointerSteps, 1'b1 |=> scrub_segment == SCRUB_SEGMENT_W'($past(scrub_segment) + 1),
              clk_i, rst_ni)

endmodule
