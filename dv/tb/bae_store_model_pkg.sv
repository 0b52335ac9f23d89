// Copy model and scrub schedule of a store of triplicated scrub segments, for
// the weight store and tree store unit testbenches
package bae_store_model_pkg;

  class store_model #(
      int unsigned ITEM_W = 8,
      int unsigned BANKS = 2,
      int unsigned SEGMENTS = 32,
      int unsigned SEGMENT_ITEMS = 1,
      int unsigned ITEMS = 1
  );
    localparam int unsigned COPIES = 3;
    localparam int unsigned SLOTS = SEGMENTS * SEGMENT_ITEMS;

    logic        [ITEM_W-1:0] copies          [BANKS][   SLOTS] [COPIES];
    int unsigned              pointer;
    bit                       enable          [BANKS][SEGMENTS];
    int                       blocked_bank                                = -1;
    int unsigned              blocked_segment;
    int unsigned              blocked_copy;

    // Write of the current cycle
    bit                       write_valid;
    int unsigned              write_bank;
    int unsigned              write_item;

    function void clear();
      foreach (copies[b, n, c]) copies[b][n][c] = '0;
    endfunction

    function logic [ITEM_W-1:0] vote(input int unsigned b, input int unsigned item);
      if (item >= ITEMS) return '0;
      return (copies[b][item][0] & copies[b][item][1]) | (copies[b][item][1] & copies[b][item][2])
           | (copies[b][item][2] & copies[b][item][0]);
    endfunction

    function bit mismatch(input int unsigned b, input int unsigned segment);
      for (int unsigned n = segment * SEGMENT_ITEMS; n < (segment + 1) * SEGMENT_ITEMS; n++) begin
        if (copies[b][n][0] != copies[b][n][1] || copies[b][n][1] != copies[b][n][2]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int unsigned segment_items(input int unsigned segment);
      int unsigned first = segment * SEGMENT_ITEMS;
      if (first >= ITEMS) return 0;
      if (ITEMS - first < SEGMENT_ITEMS) return ITEMS - first;
      return SEGMENT_ITEMS;
    endfunction

    function bit write_hits(input int unsigned b, input int unsigned segment);
      return write_valid && write_bank == b && write_item < ITEMS
          && write_item / SEGMENT_ITEMS == segment;
    endfunction

    // Segments clocked in this cycle, the upset flag and the gated clock edges
    function void predict(input bit pointer_flipped, output bit expect_upset,
                          output int unsigned expected_edges);
      expect_upset   = pointer_flipped;
      expected_edges = 0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned s = 0; s < SEGMENTS; s++) begin
          bit segment_mismatch;
          segment_mismatch = mismatch(b, s);
          enable[b][s] = write_hits(b, s) || (pointer == s && segment_mismatch);
          if (enable[b][s]) begin
            if (segment_mismatch) expect_upset = 1'b1;
            expected_edges += (blocked_bank == int'(b) && blocked_segment == s) ? COPIES - 1 : COPIES;
          end
        end
      end
    endfunction

    // Rising edge, with the written value already cut to the bits its item stores
    function void update(input logic [ITEM_W-1:0] written);
      logic [ITEM_W-1:0] next_value;
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned s = 0; s < SEGMENTS; s++) begin
          if (!enable[b][s]) continue;
          for (int unsigned n = s * SEGMENT_ITEMS; n < (s + 1) * SEGMENT_ITEMS; n++) begin
            if (write_hits(b, s) && write_item == n) begin
              next_value = written;
            end else begin
              next_value = vote(b, n);
            end
            for (int unsigned c = 0; c < COPIES; c++) begin
              if (blocked_bank == int'(b) && blocked_segment == s && blocked_copy == c) continue;
              copies[b][n][c] = next_value;
            end
          end
        end
      end
      pointer = (pointer + 1) % SEGMENTS;
    endfunction

  endclass

endpackage
