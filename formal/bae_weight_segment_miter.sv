// Weight segment with one copy upset, against a fault-free segment with the
// same inputs. MASK picks one of the distinct segment kinds of the build, in
// the order in which they first occur in a bank, and MASKS must name how many
// kinds the build has, so that a kind added to the item map fails here until
// it has a proof of its own. With BAE_TREE_STORE defined the segments are
// those of the classifier's tree store, with byte items and its item map.
module bae_weight_segment_miter #(
    parameter int unsigned MASK = 0,
    parameter int unsigned MASKS = 1,
`ifdef BAE_TREE_STORE
    localparam int unsigned ITEM_W = 8,
    localparam int unsigned ITEM_COUNT = bae_classifier_pkg::ITEMS_PER_SCRUB_SEGMENT,
    localparam int unsigned STORE_SEGMENTS = bae_classifier_pkg::SCRUB_SEGMENTS
`else
    localparam int unsigned ITEM_W = bae_pkg::ITEM_W,
    localparam int unsigned ITEM_COUNT = bae_pkg::ITEMS_PER_SEGMENT,
    localparam int unsigned STORE_SEGMENTS = bae_pkg::SEGMENTS
`endif
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [ITEM_COUNT-1:0]              write_i,
    input logic [    ITEM_W-1:0]              write_data_i,
    input logic                               scrub_i,
    input logic [             1:0]            upset_copy_i,
    input logic                               upset_i
);

  localparam int unsigned COPIES = 3;

  // Bits that each item of the store holds
`ifdef BAE_TREE_STORE
  function automatic logic [ITEM_W-1:0] stored_bits(input int unsigned item);
    if (item >= bae_classifier_pkg::BANK_ITEMS) return '0;
    return ITEM_W'((1 << bae_classifier_pkg::item_width(item)) - 1);
  endfunction
`else
  function automatic logic [ITEM_W-1:0] stored_bits(input int unsigned item);
    return bae_pkg::item_mask(bae_pkg::bae_item_addr_t'(item), 8'hFF);
  endfunction
`endif

  typedef logic [ITEM_COUNT-1:0][ITEM_W-1:0] segment_items_t;

  // Segment kinds of the build
  function automatic segment_items_t segment_mask(input int unsigned segment);
    for (int i = 0; i < ITEM_COUNT; i++) begin
      segment_mask[i] = stored_bits(segment * ITEM_COUNT + i);
    end
  endfunction

  function automatic int unsigned first_of_kind(input int unsigned segment);
    for (int s = 0; s < STORE_SEGMENTS; s++) begin
      if (segment_mask(s) == segment_mask(segment)) return s;
    end
    return segment;
  endfunction

  function automatic int unsigned kinds();
    kinds = 0;
    for (int s = 0; s < STORE_SEGMENTS; s++) begin
      if (first_of_kind(s) == s) kinds++;
    end
  endfunction

  function automatic segment_items_t kind_mask(input int unsigned kind);
    int unsigned seen = 0;
    for (int s = 0; s < STORE_SEGMENTS; s++) begin
      if (first_of_kind(s) == s) begin
        if (seen == kind) return segment_mask(s);
        seen++;
      end
    end
    return '0;
  endfunction

  localparam segment_items_t ITEM_MASK = kind_mask(MASK);

  if (kinds() != MASKS || MASK >= MASKS) begin : g_kinds_differ
    $error("the build has %0d segment kinds, not %0d", kinds(), MASKS);
  end

  segment_items_t reference_voted;
  segment_items_t faulty_voted;
  logic           reference_upset;
  logic           faulty_upset;

  bae_weight_segment #(
      .ITEM_W    (ITEM_W),
      .ITEM_COUNT(ITEM_COUNT),
      .ITEM_MASK (ITEM_MASK)
  ) u_reference (
      .clk_i       (clk_i),
      .copy_clk_i  ({COPIES{clk_i}}),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .scrub_i     (scrub_i),
      .voted_o     (reference_voted),
      .upset_o     (reference_upset)
  );

  bae_weight_segment #(
      .ITEM_W    (ITEM_W),
      .ITEM_COUNT(ITEM_COUNT),
      .ITEM_MASK (ITEM_MASK)
  ) u_faulty (
      .clk_i       (clk_i),
      .copy_clk_i  ({COPIES{clk_i}}),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .scrub_i     (scrub_i),
      .voted_o     (faulty_voted),
      .upset_o     (faulty_upset)
  );

  // Copies
  segment_items_t reference_copy[COPIES];
  segment_items_t faulty_copy   [COPIES];
  logic           others_agree;
  logic           flipped;
  logic           clocked;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    assign reference_copy[c] = u_reference.g_copy[c].u_copy.item_q;
    assign faulty_copy[c]    = u_faulty.g_copy[c].u_copy.item_q;
  end

  always_comb begin
    others_agree = 1'b1;
    for (int c = 0; c < COPIES; c++) begin
      if (c != int'(upset_copy_i) && faulty_copy[c] != reference_copy[0]) begin
        others_agree = 1'b0;
      end
    end
  end

  assign flipped = faulty_copy[upset_copy_i] != reference_copy[0];
  assign clocked = |write_i || (scrub_i && flipped);

  // The proof starts in any state that the fault-free segment can reach, with
  // copy upset_copy_i of the upset segment holding any value. The flip is
  // pending until the segment is next clocked.
  logic       pending_q;
  logic       pending;

`ifdef FORMAL
  logic       started_q = 1'b0;
  logic [1:0] upset_copy_q;

  assign pending = pending_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    upset_copy_q <= upset_copy_i;
    pending_q    <= pending && rst_ni && !clocked;
  end

  always_comb begin
    assume (upset_copy_i < 2'(COPIES));
    if (started_q) begin
      assume (upset_copy_i == upset_copy_q);
    end else begin
      assume (pending_q);
      assume (reference_copy[1] == reference_copy[0] && reference_copy[2] == reference_copy[0]);
      assume ((reference_copy[0] & ~ITEM_MASK) == '0);
      assume (others_agree);
    end
  end

  always_comb begin
    // State that the fault-free segment reaches, and the copies that stay good
    a_reference_agree :
    assert (reference_copy[1] == reference_copy[0] && reference_copy[2] == reference_copy[0]);
    a_stored_clear : assert ((reference_copy[0] & ~ITEM_MASK) == '0);
    a_others_agree : assert (others_agree);

    // Voter output, mismatch and correction
    a_voted_equal : assert (faulty_voted == reference_voted);
    a_reference_clear : assert (!u_reference.mismatch);
    a_mismatch_flags : assert (u_faulty.mismatch == flipped);
    a_corrected : assert (pending || !flipped);

    // Upset output
    a_reference_quiet : assert (!reference_upset);
    a_upset_flags : assert (faulty_upset == (clocked && flipped));
  end
`else
  // The testbench flips copy upset_copy_i after a rising edge and says so on
  // upset_i in the same cycle
  assign pending = pending_q || upset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending && !clocked;
    end
  end

  a_reference_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reference_copy[1] == reference_copy[0] && reference_copy[2] == reference_copy[0]);
  a_stored_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reference_copy[0] & ~ITEM_MASK) == '0);
  a_others_agree : assert property (@(posedge clk_i) disable iff (!rst_ni) others_agree);
  a_voted_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulty_voted == reference_voted);
  a_reference_clear : assert property (@(posedge clk_i) disable iff (!rst_ni) !u_reference.mismatch);
  a_mismatch_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_faulty.mismatch == flipped);
  a_corrected : assert property (@(posedge clk_i) disable iff (!rst_ni) pending || !flipped);
  a_reference_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni) !reference_upset);
  a_upset_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) faulty_upset == (clocked && flipped));
`endif

endmodule
