// Two weight banks, every item bit held in three copies with a voter and a
// mismatch detector. Each bank is cut into 32 scrub segments, and every copy
// of a segment has a clock gate of its own that opens only when the segment is
// written or corrected. The scrubber visits segment i of both banks in cycle
// i mod 32 and rewrites a segment whose copies disagree with the voted value,
// except for an item written in the same cycle, which takes the new value.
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
  localparam int unsigned COPIES = 3;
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
  logic      [       BANKS-1:0][SEGMENTS-1:0] segment_written;
  logic      [       BANKS-1:0][SEGMENTS-1:0] segment_mismatch;
  logic      [       BANKS-1:0][SEGMENTS-1:0] segment_enable;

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

      bae_item_t [ITEMS_PER_SEGMENT-1:0] copy_q        [COPIES];
      bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_voted;
      bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_d;
      logic      [ITEMS_PER_SEGMENT-1:0] item_written;

      // Write select
      for (genvar i = 0; i < ITEMS_PER_SEGMENT; i++) begin : g_item
        localparam int unsigned ITEM = FIRST_ITEM + i;

        if (ITEM < ITEMS) begin : g_decode
          assign item_written[i] = bank_written[b] && write_row[ITEM/DECODE_LINES]
                                && write_column[ITEM%DECODE_LINES];
        end else begin : g_pad
          assign item_written[i] = 1'b0;
        end

        assign segment_d[i] = item_written[i] ? item_write_i.data : segment_voted[i];
      end

      // Voter and mismatch
      assign segment_voted = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2])
                           | (copy_q[2] & copy_q[0]);
      assign segment_mismatch[b][s] = |((copy_q[0] ^ copy_q[1]) | (copy_q[1] ^ copy_q[2]));

      // Segment clock enable
      assign segment_written[b][s] = |item_written;
      assign segment_enable[b][s] = segment_written[b][s]
                                  || (scrub_visit[s] && segment_mismatch[b][s]);

      // Copies
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        bae_weight_copy #(
            .FIRST_ITEM(FIRST_ITEM)
        ) u_copy (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .enable_i(segment_enable[b][s]),
            .d_i     (segment_d),
            .q_o     (copy_q[c])
        );
      end

      assign voted[b][FIRST_ITEM+:ITEMS_PER_SEGMENT] = segment_voted;
    end
  end

  // Corrections
  assign upset_o = |(segment_enable & segment_mismatch) || pointer_upset;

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
