// Weight store unit testbench
module bae_store_tb;
  import bae_pkg::*;
  import bae_store_model_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;
  localparam int unsigned SLOTS = SEGMENTS * ITEMS_PER_SEGMENT;
  localparam int unsigned REPAIR_LIMIT = 34;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned REPORT_LIMIT = 20;

  // Item map as the specification gives it
  localparam int unsigned CONV_FIRST = CHANNELS;
  localparam int unsigned DENSE_FIRST = CONV_FIRST + 9 * FILTERS;
  localparam int unsigned SHIFT_FIRST = DENSE_FIRST + LATENTS * CONV_OUTPUTS;
  localparam int unsigned ITEM_COUNT = SHIFT_FIRST + 2;
`ifdef BAE_SMALL
  localparam int unsigned SPEC_ITEMS = 182;
`else
  localparam int unsigned SPEC_ITEMS = 1658;
`endif
  localparam int unsigned SWEEP_SPAN = ITEM_COUNT + 3;

  typedef struct {
    int unsigned bank;
    int unsigned item;
    int unsigned cycle;
  } flip_t;

  // Design
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  bae_item_write_t       item_write = '0;
  logic                  read_bank = 1'b0;
  bae_item_addr_t        read_addr = '0;
  bae_item_t             read_data;
  bae_bank_t       [1:0] bank;
  logic                  upset;

  always #5 clk = !clk;

  if (1) begin : dut
    bae_weight_store u_weight_store (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .item_write_i    (item_write),
        .item_read_bank_i(read_bank),
        .item_read_addr_i(read_addr),
        .item_read_data_o(read_data),
        .bank_o          (bank),
        .upset_o         (upset)
    );
  end

  bae_store_backdoor u_backdoor ();

  // Gated clock edges
  int unsigned gated_edges = 0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        always @(posedge dut.u_weight_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.gated_clock) begin
          if (rst_n) gated_edges++;
        end
      end
    end
  end

  // Model of the three copies and the scrub schedule
  store_model #(
      .ITEM_W(ITEM_W),
      .BANKS(BANKS),
      .SEGMENTS(SEGMENTS),
      .SEGMENT_ITEMS(ITEMS_PER_SEGMENT),
      .ITEMS(ITEM_COUNT)
  ) model = new();
  int unsigned cycle_count = 0;
  flip_t pending[$];
  int unsigned last_repair;
  bit last_upset;
  int unsigned upset_cycles = 0;
  bit pointer_flipped = 1'b0;
  bit sweep = 1'b1;
  int unsigned sweep_position = 0;

  string test_name;
  int unsigned errors;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void error(input string message);
    if (errors < REPORT_LIMIT) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, message);
    errors++;
  endfunction

  function automatic bae_item_t stored_mask(input int unsigned item);
    if (item < CONV_FIRST) return 6'h07;
    if (item < SHIFT_FIRST) return 6'h3f;
    if (item < ITEM_COUNT) return 6'h1f;
    return 6'h00;
  endfunction

  function automatic bae_bank_t expected_bank(input int unsigned b);
    bae_bank_t contents;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      contents.calib[ch] = CALIB_W'(model.vote(b, ch));
    end
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned t = 0; t < 9; t++) begin
        contents.conv[f][t] = model.vote(b, CONV_FIRST + 9 * f + t);
      end
    end
    for (int unsigned j = 0; j < LATENTS; j++) begin
      for (int unsigned o = 0; o < CONV_OUTPUTS; o++) begin
        contents.dense[j][o] = model.vote(b, DENSE_FIRST + CONV_OUTPUTS * j + o);
      end
    end
    contents.conv_shift  = SHIFT_W'(model.vote(b, SHIFT_FIRST));
    contents.dense_shift = SHIFT_W'(model.vote(b, SHIFT_FIRST + 1));
    return contents;
  endfunction

  function automatic void check_outputs();
    bae_item_t expected;

    expected = int'(read_addr) < ITEM_COUNT ? model.vote(int'(read_bank), int'(read_addr)) : '0;
    if (read_data !== expected) begin
      error($sformatf(
            "bank %0d item %0d reads %h, expected %h", read_bank, read_addr, read_data, expected));
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank[b] !== expected_bank(b)) error($sformatf("bank %0d contents differ", b));
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned n = 0; n < SLOTS; n++) begin
        for (int unsigned c = 0; c < COPIES; c++) begin
          bae_item_t held;
          held = u_backdoor.peek(b, n, c);
          if (held !== model.copies[b][n][c]) begin
            error($sformatf(
                  "bank %0d item %0d copy %0d holds %h, expected %h",
                  b,
                  n,
                  c,
                  held,
                  model.copies[b][n][c]
                  ));
          end
        end
      end
    end
  endfunction

  // Pending flips are repaired once all three copies agree again
  function automatic void check_repairs();
    for (int k = pending.size() - 1; k >= 0; k--) begin
      flip_t flip;
      bit agree;
      flip = pending[k];
      agree = u_backdoor.peek(flip.bank, flip.item, 0) === u_backdoor.peek(flip.bank, flip.item, 1)
          && u_backdoor.peek(flip.bank, flip.item, 1) === u_backdoor.peek(flip.bank, flip.item, 2);
      if (agree) begin
        last_repair = cycle_count - flip.cycle;
        if (last_repair > REPAIR_LIMIT) error($sformatf("repair took %0d cycles", last_repair));
        pending.delete(k);
      end else if (cycle_count - flip.cycle > REPAIR_LIMIT) begin
        error($sformatf("bank %0d item %0d not repaired", flip.bank, flip.item));
        pending.delete(k);
      end
    end
  endfunction

  // Scoreboard
  // Tests drive inputs and inject flips just after a falling edge. The
  // outputs are checked 1 ns later, the model follows the rising edge, and
  // the gated clocks and repairs are checked 1 ns after it.
  bit          expect_upset;
  int unsigned expected_edges;
  int unsigned edges_before;

  function automatic void predict();
    model.write_valid = item_write.valid;
    model.write_bank  = int'(item_write.bank);
    model.write_item  = int'(item_write.item);
    model.predict(pointer_flipped, expect_upset, expected_edges);
  endfunction

  always begin : scoreboard
    @(negedge clk);
    #1;
    check_outputs();
    predict();
    if (upset !== expect_upset) error($sformatf("upset %b, expected %b", upset, expect_upset));
    last_upset = upset;
    if (upset === 1'b1) upset_cycles++;
    edges_before = gated_edges;

    @(posedge clk);
    if (rst_n) model.update(item_write.data & stored_mask(int'(item_write.item)));
    cycle_count++;

    #1;
    if (rst_n && gated_edges - edges_before != expected_edges) begin
      error($sformatf(
            "%0d gated clock edges, expected %0d", gated_edges - edges_before, expected_edges));
    end
    item_write = '0;
    pointer_flipped = 1'b0;
    check_repairs();
    if (sweep) begin
      sweep_position = (sweep_position + 1) % (BANKS * SWEEP_SPAN);
      read_bank = 1'(sweep_position / SWEEP_SPAN);
      read_addr = sweep_position % SWEEP_SPAN < ITEM_COUNT + 2 ?
          bae_item_addr_t'(sweep_position % SWEEP_SPAN) : '1;
    end
  end

  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) cycle();
  endtask

  task automatic write(input int unsigned b, input int unsigned item, input bae_item_t data);
    item_write.valid = 1'b1;
    item_write.bank  = 1'(b);
    item_write.item  = bae_item_addr_t'(item);
    item_write.data  = data;
    cycle();
  endtask

  task automatic read(input int unsigned b, input int unsigned item);
    sweep = 1'b0;
    read_bank = 1'(b);
    read_addr = bae_item_addr_t'(item);
  endtask

  task automatic flip(input int unsigned b, input int unsigned item, input int unsigned copy,
                      input int unsigned bit_index);
    u_backdoor.flip(b, item, copy, bit_index);
    model.copies[b][item][copy] ^= bae_item_t'(1) << bit_index;
    pending.push_back('{bank: b, item: item, cycle: cycle_count});
  endtask

  task automatic flip_random_bit(input int unsigned b, input int unsigned item,
                                 input int unsigned copy);
    flip(b, item, copy, $urandom_range($countones(stored_mask(item)) - 1));
  endtask

  task automatic wait_for_visit(input int unsigned segment);
    while (model.pointer != segment) cycle();
  endtask

  task automatic drain();
    int unsigned limit = REPAIR_LIMIT + 1;
    while (pending.size() != 0 && limit != 0) begin
      cycle();
      limit--;
    end
  endtask

  // The first call falls at time 2, so even the first reset is an edge of
  // rst_n and clears the random power-up state through the asynchronous reset
  task automatic reset_store();
    #2 rst_n = 1'b0;
    item_write = '0;
    pending.delete();
    pointer_flipped = 1'b0;
    model.clear();

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model.pointer = 0;
  endtask

  // Segment that the scrubber visits a given number of cycles from now
  function automatic int unsigned segment_ahead(input int unsigned distance);
    return (model.pointer + distance) % SEGMENTS;
  endfunction

  // The small build has segments with fewer than two items
  task automatic align_populated(input int unsigned distance);
    while (model.segment_items(segment_ahead(distance)) < 2) cycle();
  endtask

  function automatic int unsigned random_item_in(input int unsigned segment);
    return segment * ITEMS_PER_SEGMENT + $urandom_range(model.segment_items(segment) - 1);
  endfunction

  function automatic int unsigned random_item();
    return $urandom_range(ITEM_COUNT - 1);
  endfunction

  // Gate of one copy held closed through a write cycle
  task automatic write_gate_stuck(input int unsigned copy, input int unsigned offset,
                                  input bae_item_t data);
    int unsigned b;
    int unsigned s;

    case (copy)
      0: begin
        b = 0;
        s = 3;
        force dut.u_weight_store.g_bank[0].g_segment[3].u_segment.g_copy[0].u_copy.enable_i = 1'b0;
      end
      1: begin
        b = 1;
        s = 17;
        force dut.u_weight_store.g_bank[1].g_segment[17].u_segment.g_copy[1].u_copy.enable_i = 1'b0;
      end
      default: begin
        b = 0;
        s = 29;
        force dut.u_weight_store.g_bank[0].g_segment[29].u_segment.g_copy[2].u_copy.enable_i = 1'b0;
      end
    endcase

    model.blocked_bank = int'(b);
    model.blocked_segment = s;
    model.blocked_copy = copy;
    write(b, s * ITEMS_PER_SEGMENT + offset, data);
    if (last_upset !== 1'b0) error("write with a stuck gate counted as an upset");

    case (copy)
      0: release dut.u_weight_store.g_bank[0].g_segment[3].u_segment.g_copy[0].u_copy.enable_i;
      1: release dut.u_weight_store.g_bank[1].g_segment[17].u_segment.g_copy[1].u_copy.enable_i;
      default:
      release dut.u_weight_store.g_bank[0].g_segment[29].u_segment.g_copy[2].u_copy.enable_i;
    endcase
    model.blocked_bank = -1;
    pending.push_back('{bank: b, item: s * ITEMS_PER_SEGMENT + offset, cycle: cycle_count - 1});
  endtask

  // The 1 ps wait is the backdoor's workaround for Verilator missing the
  // voter update after a hierarchical write in a clock edge's time step
  task automatic flip_pointer(input int unsigned copy, input int unsigned bit_index);
    #1ps;
    case (copy)
      0: dut.u_weight_store.u_scrub_pointer.g_copy[0].u_copy.q_q[bit_index] ^= 1'b1;
      1: dut.u_weight_store.u_scrub_pointer.g_copy[1].u_copy.q_q[bit_index] ^= 1'b1;
      default: dut.u_weight_store.u_scrub_pointer.g_copy[2].u_copy.q_q[bit_index] ^= 1'b1;
    endcase
    pointer_flipped = 1'b1;
  endtask

  function automatic void begin_test(input string name);
    test_name = name;
    errors = 0;
    sweep = 1'b1;
  endfunction

  task automatic end_test();
    drain();
    if (pending.size() != 0) error("flips left unrepaired");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", test_name, errors);
      failed++;
    end
  endtask

  // Tests
  task automatic test_reset_state();
    begin_test("reset_state");
    if (ITEM_COUNT != SPEC_ITEMS || ITEMS != SPEC_ITEMS)
      error("item count differs from the specification");
    reset_store();
    cycles(2 * SEGMENTS);
    if (upset_cycles != 0) error("upset after reset");
    end_test();
  endtask

  task automatic test_write_readback();
    bae_item_t written[BANKS][ITEM_COUNT];
    int unsigned order[ITEM_COUNT];

    begin_test("write_readback");
    foreach (order[k]) order[k] = k;
    for (int unsigned b = 0; b < BANKS; b++) begin
      order.shuffle();
      foreach (order[k]) begin
        written[b][order[k]] = bae_item_t'($urandom);
        write(b, order[k], written[b][order[k]]);
      end
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned n = 0; n < ITEM_COUNT; n++) begin
        read(b, n);
        cycle();
        if (read_data !== (written[b][n] & stored_mask(n))) begin
          error($sformatf(
                "bank %0d item %0d reads %h after writing %h", b, n, read_data, written[b][n]));
        end
      end
    end

    sweep = 1'b1;
    sweep_position = 0;
    cycles(BANKS * SWEEP_SPAN);
    end_test();
  endtask

  task automatic test_narrow_masking();
    int unsigned item[8] = '{
        0,
        CHANNELS - 1,
        1,
        CONV_FIRST,
        SHIFT_FIRST - 1,
        SHIFT_FIRST,
        SHIFT_FIRST + 1,
        SHIFT_FIRST
    };
    bae_item_t data[8] = '{6'h3f, 6'h3f, 6'h38, 6'h3f, 6'h3f, 6'h3f, 6'h3f, 6'h20};
    bae_item_t expected[8] = '{6'h07, 6'h07, 6'h00, 6'h3f, 6'h3f, 6'h1f, 6'h1f, 6'h00};

    begin_test("narrow_masking");
    for (int k = 0; k < 8; k++) begin
      write(1, item[k], data[k]);
      read(1, item[k]);
      cycle();
      if (read_data !== expected[k]) begin
        error($sformatf("item %0d reads %h after writing %h", item[k], read_data, data[k]));
      end
      for (int unsigned c = 0; c < COPIES; c++) begin
        if (u_backdoor.peek(1, item[k], c) !== expected[k]) error("copy stores unmasked bits");
      end
    end
    if (bank[1].calib[0] !== 3'h7 || bank[1].dense_shift !== 5'h1f || bank[1].conv_shift !== 5'h00) begin
      error("narrow fields of the bank differ");
    end
    end_test();
  endtask

  task automatic test_backdoor_preload();
    int unsigned upsets_before;

    begin_test("backdoor_preload");
    upsets_before = upset_cycles;
    repeat (64) begin
      int unsigned b;
      int unsigned n;
      logic [7:0] value;

      b = $urandom_range(1);
      n = random_item();
      value = 8'($urandom);
      u_backdoor.preload(b, n, value);
      for (int unsigned c = 0; c < COPIES; c++) model.copies[b][n][c] = value[5:0] & stored_mask(n);
      read(b, n);
      cycle();
      if (read_data !== (value[5:0] & stored_mask(n))) begin
        error($sformatf("bank %0d item %0d reads %h after preloading %h", b, n, read_data, value));
      end
    end
    if (upset_cycles != upsets_before) error("preload counted as an upset");
    end_test();
  endtask

  task automatic test_scrub_timing();
    begin_test("scrub_timing");
    for (int unsigned c = 0; c < COPIES; c++) begin
      for (int unsigned distance = 0; distance < SEGMENTS; distance++) begin
        int unsigned b;
        int unsigned n;
        int unsigned upsets_before;

        align_populated(distance);
        b = $urandom_range(1);
        n = random_item_in(segment_ahead(distance));
        read(b, n);
        upsets_before = upset_cycles;
        flip_random_bit(b, n, c);
        drain();
        if (last_repair != distance + 1) begin
          error($sformatf(
                "flip %0d cycles before the visit repaired after %0d", distance, last_repair));
        end
        if (upset_cycles - upsets_before != 1) error("flip not counted once");
      end
    end
    end_test();
  endtask

  task automatic test_write_clears_flip();
    int unsigned s;
    int unsigned first;
    int unsigned last;
    int unsigned upsets_before;

    begin_test("write_clears_flip");

    // Other item of the segment
    align_populated(12);
    s = segment_ahead(12);
    first = s * ITEMS_PER_SEGMENT;
    last = first + model.segment_items(s) - 1;
    flip_random_bit(0, first, 1);
    cycle();
    if (last_upset !== 1'b0) error("upset before the write");
    write(0, last, 6'h15);
    if (last_upset !== 1'b1) error("write over a flipped copy not counted");
    if (pending.size() != 0) error("write left the flip in place");
    upsets_before = upset_cycles;
    cycles(SEGMENTS);
    if (upset_cycles != upsets_before) error("flip counted again by the scrubber");

    // Flipped item itself
    align_populated(8);
    s = segment_ahead(8);
    first = s * ITEMS_PER_SEGMENT;
    flip_random_bit(1, first, 2);
    write(1, first, 6'h2a);
    if (last_upset !== 1'b1) error("write to a flipped item not counted");
    read(1, first);
    cycle();
    if (read_data !== (6'h2a & stored_mask(first))) error("written value lost");

    // Same segment of the other bank
    align_populated(8);
    s = segment_ahead(8);
    first = s * ITEMS_PER_SEGMENT;
    flip_random_bit(0, first, 0);
    write(1, first, 6'h0c);
    if (last_upset !== 1'b0) error("write to the other bank counted");
    if (pending.size() != 1) error("write to the other bank repaired the flip");
    end_test();
  endtask

  task automatic test_write_during_scrub();
    int unsigned s;
    int unsigned first;
    int unsigned last;
    int unsigned upsets_before;

    begin_test("write_during_scrub");

    // Other item of the visited segment
    align_populated(5);
    s = segment_ahead(5);
    first = s * ITEMS_PER_SEGMENT;
    last = first + model.segment_items(s) - 1;
    flip_random_bit(1, first, 0);
    wait_for_visit(s);
    write(1, last, 6'h31);
    if (last_upset !== 1'b1) error("scrub with a write not counted");
    if (pending.size() != 0) error("flip not repaired");
    read(1, last);
    cycle();
    if (read_data !== (6'h31 & stored_mask(last))) error("written value lost");

    // Flipped item written in the visit
    align_populated(5);
    s = segment_ahead(5);
    first = s * ITEMS_PER_SEGMENT;
    flip_random_bit(0, first, 1);
    wait_for_visit(s);
    write(0, first, 6'h0e);
    if (last_upset !== 1'b1) error("scrub with a write not counted");
    read(0, first);
    cycle();
    if (read_data !== (6'h0e & stored_mask(first))) error("written value lost");

    // Both banks and a write elsewhere, one count
    align_populated(5);
    s = segment_ahead(5);
    first = s * ITEMS_PER_SEGMENT;
    flip_random_bit(0, first, 2);
    flip_random_bit(1, first + 1, 0);
    wait_for_visit(s);
    upsets_before = upset_cycles;
    write(1, random_item_in((s + 7) % (SEGMENTS - 2)), 6'h3c);
    if (upset_cycles - upsets_before != 1) error("two corrections in one cycle not counted once");
    if (pending.size() != 0) error("flips not repaired");
    end_test();
  endtask

  task automatic test_stuck_gate();
    begin_test("stuck_gate");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned n;
      int unsigned offset;
      int unsigned upsets_before;
      bae_item_t   data;

      b = c == 1 ? 1 : 0;
      n = (c == 0 ? 3 : c == 1 ? 17 : 29) * ITEMS_PER_SEGMENT;
      offset = $urandom_range(ITEMS_PER_SEGMENT - 1);
      data = model.vote(b, n + offset) ^ stored_mask(n + offset);
      upsets_before = upset_cycles;
      write_gate_stuck(c, offset, data);
      read(b, n + offset);
      cycle();
      if (read_data !== data)
        error($sformatf("copy %0d stuck: reads %h, expected %h", c, read_data, data));
      if (u_backdoor.peek(b, n + offset, c) === data) error("stuck gate let the write through");
      drain();
      if (upset_cycles - upsets_before != 1) error("stuck gate repair not counted once");
    end
    end_test();
  endtask

  task automatic test_pointer_upset();
    begin_test("pointer_upset");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned n;

      flip_pointer(c, (c + 2) % SEGMENT_W);
      cycle();
      if (last_upset !== 1'b1) error("pointer flip not counted");
      cycle();
      if (last_upset !== 1'b0) error("pointer flip counted twice");

      b = c % 2;
      align_populated(9);
      n = random_item_in(segment_ahead(9));
      flip_random_bit(b, n, c);
      drain();
      if (last_repair != 10)
        error($sformatf("scrub schedule moved, repair after %0d", last_repair));
    end
    end_test();
  endtask

  task automatic test_random_traffic();
    begin_test("random_traffic");
    repeat (RANDOM_CYCLES) begin
      if ($urandom_range(3) == 0) begin
        item_write.valid = 1'b1;
        item_write.bank  = 1'($urandom);
        item_write.item  = bae_item_addr_t'($urandom_range(ITEM_COUNT - 1));
        item_write.data  = bae_item_t'($urandom);
      end

      if ($urandom_range(15) == 0) begin
        int unsigned b;
        int unsigned n;
        b = $urandom_range(1);
        n = random_item();
        if (!model.mismatch(b, n / ITEMS_PER_SEGMENT)) flip_random_bit(b, n, $urandom_range(2));
      end

      cycle();
    end
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    int unsigned n;

    begin_test("reset_in_traffic");
    repeat (50) begin
      item_write.valid = 1'b1;
      item_write.bank  = 1'($urandom);
      item_write.item  = bae_item_addr_t'(random_item());
      item_write.data  = bae_item_t'($urandom);
      cycle();
    end
    flip_random_bit(0, random_item_in(2), 1);
    reset_store();

    n = random_item();
    write(1, n, 6'h2d);
    read(1, n);
    cycle();
    if (read_data !== (6'h2d & stored_mask(n))) error("write in the first cycle after reset lost");

    // Scrub schedule restarts with segment 0 in the first cycle
    reset_store();
    n = random_item_in(6);
    flip_random_bit(1, n, 2);
    drain();
    if (last_repair != 7)
      error($sformatf("scrub schedule after reset, repair after %0d", last_repair));
    end_test();
  endtask

  initial begin
    test_reset_state();
    test_write_readback();
    test_narrow_masking();
    test_backdoor_preload();
    test_scrub_timing();
    test_write_clears_flip();
    test_write_during_scrub();
    test_stuck_gate();
    test_pointer_upset();
    test_random_traffic();
    test_reset_in_traffic();

    $display("store: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "weight store unit test failed");
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "weight store unit test timed out");
  end

endmodule
