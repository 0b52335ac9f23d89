// Write, scrub and read selection of a store cut into scrub segments of
// triplicated items, used by the weight store and the tree store. A write
// reaches one item of one bank through a row and column predecode of its
// address, the scrub pointer selects the same segment in every bank, and a read
// of an address past the last item returns zero.
`include "bae_assert.svh"

module bae_store_access #(
    parameter int unsigned ITEM_W = 8,
    parameter int unsigned BANKS = 2,
    parameter int unsigned SEGMENTS = 32,
    parameter int unsigned SEGMENT_ITEMS = 1,
    parameter int unsigned ITEMS = 1,
    parameter int unsigned ADDR_W = 12,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned SEGMENT_W = $clog2(SEGMENTS),
    localparam int unsigned SLOTS = SEGMENTS * SEGMENT_ITEMS
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  write_valid_i,
    input  logic [   BANK_W-1:0]                                  write_bank_i,
    input  logic [   ADDR_W-1:0]                                  write_item_i,
    input  logic [SEGMENT_W-1:0]                                  scrub_segment_i,
    input  logic [   BANK_W-1:0]                                  read_bank_i,
    input  logic [   ADDR_W-1:0]                                  read_item_i,
    input  logic [    BANKS-1:0][   SLOTS-1:0][       ITEM_W-1:0] voted_i,
    output logic [ SEGMENTS-1:0]                                  scrub_visit_o,
    output logic [    BANKS-1:0][SEGMENTS-1:0][SEGMENT_ITEMS-1:0] item_written_o,
    output logic [   ITEM_W-1:0]                                  read_data_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned DECODE_W = ADDR_W / 2;
  localparam int unsigned DECODE_LINES = 2 ** DECODE_W;

  logic [       BANKS-1:0] bank_written;
  logic [DECODE_LINES-1:0] write_row;
  logic [DECODE_LINES-1:0] write_column;

  // Scrub select
  always_comb begin
    scrub_visit_o = '0;
    scrub_visit_o[scrub_segment_i] = 1'b1;
  end

  // Write address predecode
  always_comb begin
    write_row = '0;
    write_row[write_item_i[ADDR_W-1:DECODE_W]] = 1'b1;

    write_column = '0;
    write_column[write_item_i[DECODE_W-1:0]] = 1'b1;

    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = write_valid_i && (write_bank_i == BANK_W'(b));
    end
  end

  // Item write decode
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      for (genvar i = 0; i < SEGMENT_ITEMS; i++) begin : g_item
        localparam int unsigned ITEM = s * SEGMENT_ITEMS + i;

        if (ITEM < ITEMS) begin : g_decode
          assign item_written_o[b][s][i] = bank_written[b] && write_row[ITEM/DECODE_LINES]
                                        && write_column[ITEM%DECODE_LINES];
        end else begin : g_pad
          assign item_written_o[b][s][i] = 1'b0;
        end
      end
    end
  end

  // Readback
  always_comb begin
    read_data_o = '0;
    if (read_item_i < ADDR_W'(ITEMS)) begin
      read_data_o = voted_i[read_bank_i][read_item_i[SLOT_W-1:0]];
    end
  end

  // Assertions
`ifdef BAE_ASSERTIONS_ON
  logic [BANKS-1:0][SEGMENTS-1:0] segment_written;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_written
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment_written
      assign segment_written[b][s] = |item_written_o[b][s];
    end
  end
`endif

  `BAE_ASSERT_INIT(a_segments_hold_bank, SLOTS >= ITEMS)
  `BAE_ASSERT_INIT(a_predecode_covers_address, 2 * DECODE_W == ADDR_W)
  `BAE_ASSERT_INIT(a_scrub_pointer_covers_segments, 2 ** SEGMENT_W == SEGMENTS)
  `BAE_ASSERT(a_write_hits_one_segment, $onehot0(segment_written), clk_i, rst_ni)
  `BAE_ASSERT(a_write_reaches_item,
              write_valid_i && (write_item_i < ADDR_W'(ITEMS)) |-> |segment_written, clk_i, rst_ni)

endmodule
