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
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned DECODE_W = ITEM_ADDR_W / 2;
  localparam int unsigned DECODE_LINES = 2 ** DECODE_W;

  logic      [   SEGMENT_W-1:0]               scrub_segment;
  logic      [    SEGMENTS-1:0]               scrub_visit;
  logic                                       pointer_upset;
  logic      [       BANKS-1:0]               bank_written;
  logic      [DECODE_LINES-1:0]               write_row;
  logic      [DECODE_LINES-1:0]               write_column;
  bae_item_t [       BANKS-1:0][   SLOTS-1:0] voted;
  logic      [       BANKS-1:0][SEGMENTS-1:0] segment_upset;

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

  always_comb begin
    scrub_visit = '0;
    scrub_visit[scrub_segment] = 1'b1;
  end

  // Write address predecode
  always_comb begin
    write_row = '0;
    write_row[item_write_i.item[ITEM_ADDR_W-1:DECODE_W]] = 1'b1;

    write_column = '0;
    write_column[item_write_i.item[DECODE_W-1:0]] = 1'b1;

    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = item_write_i.valid && (item_write_i.bank == 1'(b));
    end
  end

  // Segments
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      localparam int unsigned FIRST_ITEM = s * ITEMS_PER_SEGMENT;

      logic [ITEMS_PER_SEGMENT-1:0] item_written;

      // Write decode
      for (genvar i = 0; i < ITEMS_PER_SEGMENT; i++) begin : g_item
        localparam int unsigned ITEM = FIRST_ITEM + i;

        if (ITEM < ITEMS) begin : g_decode
          assign item_written[i] = bank_written[b] && write_row[ITEM/DECODE_LINES]
                                && write_column[ITEM%DECODE_LINES];
        end else begin : g_pad
          assign item_written[i] = 1'b0;
        end
      end

      bae_weight_segment #(
          .ITEM_MASK(segment_mask(FIRST_ITEM))
      ) u_segment (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .write_i     (item_written),
          .write_data_i(item_write_i.data),
          .scrub_i     (scrub_visit[s]),
          .voted_o     (voted[b][FIRST_ITEM+:ITEMS_PER_SEGMENT]),
          .upset_o     (segment_upset[b][s])
      );
    end
  end

  // Corrections
  assign upset_o = |segment_upset || pointer_upset;

  // Readback
  always_comb begin
    item_read_data_o = '0;
    if (item_read_addr_i < ITEM_ADDR_W'(ITEMS)) begin
      item_read_data_o = voted[item_read_bank_i][item_read_addr_i[SLOT_W-1:0]];
    end
  end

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
`ifdef BAE_ASSERTIONS_ON
  logic [BANKS-1:0][SEGMENTS-1:0] segment_written;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_written
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment_written
      assign segment_written[b][s] = |g_bank[b].g_segment[s].item_written;
    end
  end
`endif

  `BAE_ASSERT_INIT(SegmentsHoldBank, SLOTS >= ITEMS)
  `BAE_ASSERT_INIT(PredecodeCoversAddress, 2 * DECODE_W == ITEM_ADDR_W)
  `BAE_ASSERT(WriteHitsOneSegment, $onehot0(segment_written), clk_i, rst_ni)
  `BAE_ASSERT(WriteReachesItem,
              item_write_i.valid && (item_write_i.item < ITEM_ADDR_W'(ITEMS)) |-> |segment_written,
              clk_i, rst_ni)
  `BAE_ASSERT(ReadbackNarrowClear, (item_read_data_o & ~item_mask(item_read_addr_i, 8'hFF)) == '0,
              clk_i, rst_ni)
  `BAE_ASSERT(PointerSteps, 1'b1 |=> scrub_segment == SEGMENT_W'($past(scrub_segment) + 1), clk_i,
              rst_ni)

endmodule
