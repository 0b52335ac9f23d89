// Weight store with one copy of every segment and of the scrub pointer upset,
// against a fault-free store with the same inputs
module bae_weight_store_miter
  import bae_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input bae_item_write_t       item_write_i,
    input logic                  item_read_bank_i,
    input bae_item_addr_t        item_read_addr_i,
    input logic                  upset_i,
    input logic            [1:0] upset_copy_i
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;

  typedef bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_items_t;
  typedef logic [BANKS-1:0][SEGMENTS-1:0] segment_flags_t;

  bae_item_t             reference_read_data;
  bae_item_t             faulty_read_data;
  bae_bank_t [BANKS-1:0] reference_bank;
  bae_bank_t [BANKS-1:0] faulty_bank;
  logic                  reference_upset;
  logic                  faulty_upset;

  bae_weight_store u_reference (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .item_write_i    (item_write_i),
      .item_read_bank_i(item_read_bank_i),
      .item_read_addr_i(item_read_addr_i),
      .item_read_data_o(reference_read_data),
      .bank_o          (reference_bank),
      .upset_o         (reference_upset)
  );

  bae_weight_store u_faulty (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .item_write_i    (item_write_i),
      .item_read_bank_i(item_read_bank_i),
      .item_read_addr_i(item_read_addr_i),
      .item_read_data_o(faulty_read_data),
      .bank_o          (faulty_bank),
      .upset_o         (faulty_upset)
  );

  // Scrub pointer
  logic [SEGMENT_W-1:0] reference_pointer;
  logic [SEGMENT_W-1:0] pointer_copy      [COPIES];
  logic [SEGMENT_W-1:0] faulty_pointer    [COPIES];
  logic                 pointer_agree;
  logic                 pointer_others;
  logic                 pointer_flipped;

  for (genvar c = 0; c < COPIES; c++) begin : g_pointer
    assign pointer_copy[c]   = u_reference.u_banks.u_scrub_pointer.g_copy[c].u_copy.q_q;
    assign faulty_pointer[c] = u_faulty.u_banks.u_scrub_pointer.g_copy[c].u_copy.q_q;
  end

  assign reference_pointer = pointer_copy[0];
  assign pointer_agree = pointer_copy[1] == reference_pointer && pointer_copy[2] == reference_pointer;
  assign pointer_flipped = faulty_pointer[upset_copy_i] != reference_pointer;

  always_comb begin
    pointer_others = 1'b1;
    for (int c = 0; c < COPIES; c++) begin
      if (c != int'(upset_copy_i) && faulty_pointer[c] != reference_pointer) begin
        pointer_others = 1'b0;
      end
    end
  end

  // Segments
  // The segment facts are those that the segment proof shows for one segment
  // with the same inputs in both stores, and the store facts give those inputs
  // from the write port and the voted pointer. The store proof cuts the voter
  // and mismatch outputs of every segment, so there a segment's flip is its
  // mismatch and the copy facts are left to the segment proof.
`ifndef FORMAL
  segment_flags_t reference_agree;
  segment_flags_t stored_clear;
  segment_flags_t others_agree;
  segment_flags_t mismatch_flags;
`endif
  segment_flags_t voted_equal;
  segment_flags_t reference_clear;
  segment_flags_t flipped;
  segment_flags_t clocked;
  segment_flags_t segment_quiet;
  segment_flags_t segment_upset_flags;
  segment_flags_t kind_proved;
  segment_flags_t inputs_equal;
  segment_flags_t write_decoded;
  segment_flags_t scrub_decoded;
  segment_flags_t pending_q;
  segment_flags_t pending;
  logic           pointer_pending_q;
  logic           pointer_pending;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      localparam int unsigned FIRST_ITEM = s * ITEMS_PER_SEGMENT;

      segment_items_t                         stored;
      logic           [ITEMS_PER_SEGMENT-1:0] write;
      logic           [ITEMS_PER_SEGMENT-1:0] expected_write;
      logic                                   scrub;
      logic                                   mismatch;

      assign write = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.write_i;
      assign scrub = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.scrub_i;
      assign mismatch = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.mismatch;

      for (genvar i = 0; i < ITEMS_PER_SEGMENT; i++) begin : g_item
        assign stored[i] = item_mask(bae_item_addr_t'(FIRST_ITEM + i), 8'hFF);
        assign expected_write[i] = item_write_i.valid && (item_write_i.bank == 1'(b))
                                && (item_write_i.item == ITEM_ADDR_W'(FIRST_ITEM + i))
                                && (FIRST_ITEM + i < ITEMS);
      end

      // Copy facts
`ifdef FORMAL
      assign flipped[b][s] = mismatch;
`else
      begin : g_copies
        segment_items_t reference_copy[COPIES];
        segment_items_t faulty_copy   [COPIES];
        logic           others_same;

        for (genvar c = 0; c < COPIES; c++) begin : g_copy
          assign reference_copy[c] = u_reference.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
          assign faulty_copy[c] = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
        end

        always_comb begin
          others_same = 1'b1;
          for (int c = 0; c < COPIES; c++) begin
            if (c != int'(upset_copy_i) && faulty_copy[c] != reference_copy[0]) begin
              others_same = 1'b0;
            end
          end
        end

        assign reference_agree[b][s] = (reference_copy[1] == reference_copy[0])
                                    && (reference_copy[2] == reference_copy[0]);
        assign stored_clear[b][s] = (reference_copy[0] & ~stored) == '0;
        assign others_agree[b][s] = others_same;
        assign flipped[b][s] = faulty_copy[upset_copy_i] != reference_copy[0];
        assign mismatch_flags[b][s] = mismatch == flipped[b][s];
      end
`endif

      // Segment facts
      assign voted_equal[b][s] = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.voted_o
                              == u_reference.u_banks.g_bank[b].g_segment[s].u_segment.voted_o;
      assign reference_clear[b][s] = !u_reference.u_banks.g_bank[b].g_segment[s].u_segment.mismatch;
      assign clocked[b][s] = |write || (scrub && flipped[b][s]);
      assign segment_quiet[b][s] = !u_reference.u_banks.g_bank[b].g_segment[s].u_segment.upset_o;
      assign segment_upset_flags[b][s] = u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.upset_o
                                      == (clocked[b][s] && flipped[b][s]);

      // Store facts
      assign kind_proved[b][s] = (u_reference.u_banks.g_bank[b].g_segment[s].u_segment.ITEM_MASK == stored)
          && (u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.ITEM_MASK == stored);
      assign inputs_equal[b][s] = (write == u_reference.u_banks.g_bank[b].g_segment[s].u_segment.write_i)
          && (scrub == u_reference.u_banks.g_bank[b].g_segment[s].u_segment.scrub_i);
      assign write_decoded[b][s] = write == expected_write;
      assign scrub_decoded[b][s] = scrub == (reference_pointer == SEGMENT_W'(s));
    end
  end

  // Pending upsets
  // A flip is pending until its segment is next clocked, and a pointer flip
  // until the next edge, because every pointer copy reloads in every cycle.
  // The proof starts with every copy of the upset store flipped, and the
  // simulation flags the cycles in which it makes flips.
  assign pending = pending_q | {BANKS * SEGMENTS{upset_i}};
  assign pointer_pending = pointer_pending_q || upset_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q         <= '0;
      pointer_pending_q <= 1'b0;
    end else begin
      pending_q         <= pending & ~clocked;
      pointer_pending_q <= 1'b0;
    end
  end

`ifdef FORMAL
  // The first state is any state that the fault-free store can reach, with
  // one copy of every segment and of the pointer in the upset store holding
  // any value
  logic       started_q = 1'b0;
  logic [1:0] upset_copy_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    upset_copy_q <= upset_copy_i;
  end

  always_comb begin
    assume (upset_copy_i < 2'(COPIES));
    assume (!upset_i);
    if (started_q) begin
      assume (upset_copy_i == upset_copy_q);
    end else begin
      assume (pending_q == '1);
      assume (pointer_pending_q);
      assume (pointer_agree);
      assume (pointer_others);
    end
  end

  // Segment facts, shown by the segment proof for every kind of segment
  always_comb begin
    assume (voted_equal == '1);
    assume (reference_clear == '1);
    assume ((flipped & ~pending) == '0);
  end

  always_comb begin
    a_segment_quiet : assert (segment_quiet == '1);
    a_segment_upset_flags : assert (segment_upset_flags == '1);
  end

  // Store facts
  always_comb begin
    a_kind_proved : assert (kind_proved == '1);
    a_inputs_equal : assert (inputs_equal == '1);
    a_write_decoded : assert (write_decoded == '1);
    a_scrub_decoded : assert (scrub_decoded == '1);
    a_pointer_agree : assert (pointer_agree);
    a_pointer_others : assert (pointer_others);
    a_pointer_corrected : assert (pointer_pending || !pointer_flipped);
    a_banks_equal : assert (faulty_bank == reference_bank);
    a_readback_equal : assert (faulty_read_data == reference_read_data);
    a_reference_quiet : assert (!reference_upset);
    a_upset_flags : assert (faulty_upset == (|(clocked & flipped) || pointer_flipped));
  end
`else
  // Segment facts
  a_reference_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reference_agree == '1);
  a_stored_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_clear == '1);
  a_others_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) others_agree == '1);
  a_voted_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) voted_equal == '1);
  a_reference_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reference_clear == '1);
  a_mismatch_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mismatch_flags == '1);
  a_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flipped & ~pending) == '0);
  a_segment_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) segment_quiet == '1);
  a_segment_upset_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) segment_upset_flags == '1);

  // Store facts
  a_kind_proved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_proved == '1);
  a_inputs_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inputs_equal == '1);
  a_write_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_decoded == '1);
  a_scrub_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_decoded == '1);
  a_pointer_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_agree);
  a_pointer_others :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_others);
  a_pointer_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_pending || !pointer_flipped);
  a_banks_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulty_bank == reference_bank);
  a_readback_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulty_read_data == reference_read_data);
  a_reference_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reference_upset);
  a_upset_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      faulty_upset == (|(clocked & flipped) || pointer_flipped));
`endif

endmodule
