// Two weight banks, each cut into 32 scrub segments of triplicated items. The
// scrubber visits segment i of both banks in cycle i mod 32, and a visited
// segment whose copies disagree is rewritten with the voted value, except for
// an item written in the same cycle, which takes the new value. Segments differ
// only in the bits their items store, so few distinct segments are built.
`include "bae_assert.svh"

module bae_weight_store
  import bae_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  bae_item_write_t       item_write_i,
    input  logic                  item_read_bank_i,
    input  bae_item_addr_t        item_read_addr_i,
    output bae_item_t             item_read_data_o,
    output bae_bank_t       [1:0] bank_o,
    output logic                  upset_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = SEGMENTS * ITEMS_PER_SEGMENT;

  logic      [SEGMENT_W-1:0]                                      scrub_segment;
  logic      [ SEGMENTS-1:0]                                      scrub_visit;
  logic                                                           pointer_upset;
  logic      [    BANKS-1:0][SEGMENTS-1:0][ITEMS_PER_SEGMENT-1:0] item_written;
  bae_item_t [    BANKS-1:0][   SLOTS-1:0]                        voted;
  logic      [    BANKS-1:0][SEGMENTS-1:0]                        segment_upset;

  // Bits stored by the items of the segment starting at first_item
  function automatic bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_mask(input int unsigned first_item);
    for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
      segment_mask[i] = item_mask(bae_item_addr_t'(first_item + i), 8'hFF);
    end
  endfunction

  // Scrub pointer
  bae_tmr_reg #(
      .WIDTH(SEGMENT_W)
  ) u_scrub_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scrub_segment + SEGMENT_W'(1)),
      .q_o       (scrub_segment),
      .mismatch_o(pointer_upset)
  );

  // Write, scrub and read selection
  bae_store_access #(
      .ITEM_W       (ITEM_W),
      .BANKS        (BANKS),
      .SEGMENTS     (SEGMENTS),
      .SEGMENT_ITEMS(ITEMS_PER_SEGMENT),
      .ITEMS        (ITEMS),
      .ADDR_W       (ITEM_ADDR_W)
  ) u_access (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (item_write_i.valid),
      .write_bank_i   (item_write_i.bank),
      .write_item_i   (item_write_i.item),
      .scrub_segment_i(scrub_segment),
      .read_bank_i    (item_read_bank_i),
      .read_item_i    (item_read_addr_i),
      .voted_i        (voted),
      .scrub_visit_o  (scrub_visit),
      .item_written_o (item_written),
      .read_data_o    (item_read_data_o)
  );

  // Segments
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      localparam int unsigned FIRST_ITEM = s * ITEMS_PER_SEGMENT;

      bae_weight_segment #(
          .ITEM_MASK(segment_mask(FIRST_ITEM))
      ) u_segment (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .write_i     (item_written[b][s]),
          .write_data_i(item_write_i.data),
          .scrub_i     (scrub_visit[s]),
          .voted_o     (voted[b][FIRST_ITEM+:ITEMS_PER_SEGMENT]),
          .upset_o     (segment_upset[b][s])
      );
    end
  end

  // Corrections
  assign upset_o = |segment_upset || pointer_upset;

  // Bank contents in datapath layout
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        bank_o[b].calib[ch] = voted[b][ITEM_CALIB_BASE+ch][CALIB_W-1:0];
      end

      for (int f = 0; f < FILTERS; f++) begin
        for (int t = 0; t < TAPS; t++) begin
          bank_o[b].conv[f][t] = voted[b][ITEM_CONV_BASE+f*TAPS+t];
        end
      end

      for (int l = 0; l < LATENTS; l++) begin
        for (int o = 0; o < CONV_OUTPUTS; o++) begin
          bank_o[b].dense[l][o] = voted[b][ITEM_DENSE_BASE+l*CONV_OUTPUTS+o];
        end
      end

      bank_o[b].conv_shift  = voted[b][ITEM_CONV_SHIFT][SHIFT_W-1:0];
      bank_o[b].dense_shift = voted[b][ITEM_DENSE_SHIFT][SHIFT_W-1:0];
    end
  end

  // Assertions
  `BAE_ASSERT(ReadbackNarrowClear, (item_read_data_o & ~item_mask(item_read_addr_i, 8'hFF)) == '0,
              clk_i, rst_ni)
  `BAE_ASSERT(PointerSteps, 1'b1 |=> scrub_segment == SEGMENT_W'($past(scrub_segment) + 1), clk_i,
              rst_ni)

endmodule
