// Banks of a scrubbed store, cut into segments of triplicated items, with the
// scrub pointer and the write, scrub and read selection. The weight store and
// the tree store are both built from it and only map the voted items to their
// bank layout. ITEM_MASK gives the bits that each slot of a bank stores, and
// every segment takes its share of it. With GROUP_GATES set, copy c of every
// segment of a bank is clocked through a group gate of its own, which stays
// closed unless the bank is written or one of its segments repaired.
`include "bae_assert.svh"

module bae_store_banks #(
    parameter int unsigned ITEM_W = 8,
    parameter int unsigned BANKS = 2,
    parameter int unsigned SEGMENTS = 32,
    parameter int unsigned SEGMENT_ITEMS = 1,
    parameter int unsigned ITEMS = 1,
    parameter int unsigned ADDR_W = 12,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned SEGMENT_W = $clog2(SEGMENTS),
    localparam int unsigned SLOTS = SEGMENTS * SEGMENT_ITEMS,
    parameter logic [SLOTS-1:0][ITEM_W-1:0] ITEM_MASK = '1,
    parameter bit GROUP_GATES = 1'b0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     write_valid_i,
    input  logic [BANK_W-1:0]                        write_bank_i,
    input  logic [ADDR_W-1:0]                        write_item_i,
    input  logic [ITEM_W-1:0]                        write_data_i,
    input  logic [BANK_W-1:0]                        read_bank_i,
    input  logic [ADDR_W-1:0]                        read_item_i,
    output logic [ITEM_W-1:0]                        read_data_o,
    output logic [ BANKS-1:0][SLOTS-1:0][ITEM_W-1:0] voted_o,
    output logic                                     upset_o
);

  localparam int unsigned COPIES = 3;

  logic [SEGMENT_W-1:0]                                  scrub_segment;
  logic [ SEGMENTS-1:0]                                  scrub_visit;
  logic                                                  pointer_upset;
  logic [    BANKS-1:0][SEGMENTS-1:0][SEGMENT_ITEMS-1:0] item_written;
  logic [    BANKS-1:0][SEGMENTS-1:0]                    segment_upset;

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
      .SEGMENT_ITEMS(SEGMENT_ITEMS),
      .ITEMS        (ITEMS),
      .ADDR_W       (ADDR_W)
  ) u_access (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (write_valid_i),
      .write_bank_i   (write_bank_i),
      .write_item_i   (write_item_i),
      .scrub_segment_i(scrub_segment),
      .read_bank_i    (read_bank_i),
      .read_item_i    (read_item_i),
      .voted_i        (voted_o),
      .scrub_visit_o  (scrub_visit),
      .item_written_o (item_written),
      .read_data_o    (read_data_o)
  );

  // Segments
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [COPIES-1:0] copy_clock;

    // A group gate reaches one copy index only, so that a fault in it leaves
    // two copies of every item untouched
    if (GROUP_GATES) begin : g_grouped
      for (genvar c = 0; c < COPIES; c++) begin : g_clock
        bae_group_gate #(
            .BANK_W  (BANK_W),
            .BANK    (b),
            .SEGMENTS(SEGMENTS)
        ) u_group (
            .clk_i          (clk_i),
            .write_valid_i  (write_valid_i),
            .write_bank_i   (write_bank_i),
            .segment_upset_i(segment_upset[b]),
            .gclk_o         (copy_clock[c])
        );
      end
    end else begin : g_core_clock
      assign copy_clock = {COPIES{clk_i}};
    end

    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      localparam int unsigned FIRST_ITEM = s * SEGMENT_ITEMS;

      bae_weight_segment #(
          .ITEM_W    (ITEM_W),
          .ITEM_COUNT(SEGMENT_ITEMS),
          .ITEM_MASK (ITEM_MASK[FIRST_ITEM+:SEGMENT_ITEMS])
      ) u_segment (
          .clk_i       (clk_i),
          .copy_clk_i  (copy_clock),
          .rst_ni      (rst_ni),
          .write_i     (item_written[b][s]),
          .write_data_i(write_data_i),
          .scrub_i     (scrub_visit[s]),
          .voted_o     (voted_o[b][FIRST_ITEM+:SEGMENT_ITEMS]),
          .upset_o     (segment_upset[b][s])
      );
    end
  end

  // Corrections
  assign upset_o = |segment_upset || pointer_upset;

  // Assertions
  `BAE_ASSERT(a_pointer_steps, 1'b1 |=> scrub_segment == SEGMENT_W'($past(scrub_segment) + 1),
              clk_i, rst_ni)

endmodule
