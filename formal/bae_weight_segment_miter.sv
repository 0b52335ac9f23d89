// Weight segment with one copy upset, against a fault-free segment with the
// same inputs. MASK picks one of the distinct segment kinds of the build, in
// the order in which they first occur in a bank, and MASKS must name how many
// kinds the build has, so that a kind added to the item map fails here until
// it has a proof of its own.
module bae_weight_segment_miter
  import bae_pkg::*;
#(
    parameter int unsigned MASK  = 0,
    parameter int unsigned MASKS = 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic      [ITEMS_PER_SEGMENT-1:0] write_i,
    input bae_item_t                         write_data_i,
    input logic                              scrub_i,
    input logic      [                  1:0] upset_copy_i
);

  localparam int unsigned COPIES = 3;

  typedef bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_items_t;

  // Segment kinds of the build
  function automatic segment_items_t segment_mask(input int unsigned segment);
    for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
      segment_mask[i] = item_mask(bae_item_addr_t'(segment * ITEMS_PER_SEGMENT + i), 8'hFF);
    end
  endfunction

  function automatic int unsigned first_of_kind(input int unsigned segment);
    for (int s = 0; s < SEGMENTS; s++) begin
      if (segment_mask(s) == segment_mask(segment)) return s;
    end
    return segment;
  endfunction

  function automatic int unsigned kinds();
    kinds = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (first_of_kind(s) == s) kinds++;
    end
  endfunction

  function automatic segment_items_t kind_mask(input int unsigned kind);
    int unsigned seen = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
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
      .ITEM_MASK(ITEM_MASK)
  ) u_reference (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .scrub_i     (scrub_i),
      .voted_o     (reference_voted),
      .upset_o     (reference_upset)
  );

  bae_weight_segment #(
      .ITEM_MASK(ITEM_MASK)
  ) u_faulty (
      .clk_i       (clk_i),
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
  logic       started_q = 1'b0;
  logic       pending_q;
  logic [1:0] upset_copy_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    upset_copy_q <= upset_copy_i;
    pending_q    <= pending_q && rst_ni && !clocked;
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
    a_corrected : assert (pending_q || !flipped);

    // Upset output
    a_reference_quiet : assert (!reference_upset);
    a_upset_flags : assert (faulty_upset == (clocked && flipped));
  end

endmodule
