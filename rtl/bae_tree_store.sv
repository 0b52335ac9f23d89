// Two classifier banks of byte items, each cut into 32 scrub segments of
// three voted copies, in the bank module of the weight store. Counting from
// the release of reset, the scrubber visits segment c mod 32 of both banks in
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

  item_t [BANKS-1:0][SLOTS-1:0] voted;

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

  // Bits stored by every slot of a bank
  function automatic item_t [SLOTS-1:0] bank_mask();
    for (int s = 0; s < SCRUB_SEGMENTS; s++) begin
      bank_mask[s*SEGMENT_ITEMS+:SEGMENT_ITEMS] = segment_mask(s * SEGMENT_ITEMS);
    end
  endfunction

  // Banks, scrubber and access
  bae_store_banks #(
      .ITEM_W       (ITEM_W),
      .BANKS        (BANKS),
      .SEGMENTS     (SCRUB_SEGMENTS),
      .SEGMENT_ITEMS(SEGMENT_ITEMS),
      .ITEMS        (BANK_ITEMS),
      .ADDR_W       (BANK_ITEM_ADDR_W),
      .ITEM_MASK    (bank_mask()),
      .GROUP_GATES  (1'b1)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(tree_write_i.valid),
      .write_bank_i (tree_write_i.bank),
      .write_item_i (tree_write_i.item),
      .write_data_i (tree_write_i.data),
      .read_bank_i  (read_bank_i),
      .read_item_i  (read_item_i),
      .read_data_o  (read_data_o),
      .voted_o      (voted),
      .upset_o      (upset_o)
  );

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

  `BAE_ASSERT(a_readback_stored_bits, (read_data_o & ~read_stored) == '0, clk_i, rst_ni)

endmodule
