// Tree store unit testbench
module bae_tree_store_tb;
  import bae_classifier_pkg::*;
  import bae_store_model_pkg::*;

  localparam int unsigned COPIES = 3;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned RANDOM_CYCLES = 4000;

  // Item map and scrub schedule as the specification gives them
`ifdef BAE_SMALL
  localparam int unsigned SPEC_TREES = 16;
  localparam int unsigned SPEC_ITEMS = 356;
  localparam int unsigned SPEC_SEGMENT_ITEMS = 12;
`else
  localparam int unsigned SPEC_TREES = 32;
  localparam int unsigned SPEC_ITEMS = 708;
  localparam int unsigned SPEC_SEGMENT_ITEMS = 23;
`endif
  localparam int unsigned SPEC_TREE_ITEMS = 22;
  localparam int unsigned SPEC_BIAS = SPEC_TREE_ITEMS * SPEC_TREES;
  localparam int unsigned SPEC_THRESHOLD = SPEC_BIAS + 2;
  localparam int unsigned SPEC_SEGMENTS = 32;
  localparam int unsigned REPAIR_LIMIT = SPEC_SEGMENTS;
  localparam int unsigned SLOTS = SPEC_SEGMENTS * SPEC_SEGMENT_ITEMS;
  localparam int unsigned WINDOW = 4096;

  typedef logic [7:0] byte_t;
  typedef byte_t [SPEC_SEGMENT_ITEMS-1:0] segment_value_t;

  typedef struct {
    int unsigned bank;
    int unsigned item;
    int unsigned cycle;
  } flip_t;

  // Design
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b1;
  bae_tree_write_t                  tree_write = '0;
  logic                             read_bank = 1'b0;
  bae_tree_item_t                   read_item = '0;
  byte_t                            read_data;
  bae_tree_bank_t  [     BANKS-1:0] bank;
  logic                             upset;

  always #5 clk = !clk;

  bae_tree_store u_tree_store (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tree_write_i(tree_write),
      .read_bank_i (read_bank),
      .read_item_i (read_item),
      .read_data_o (read_data),
      .bank_o      (bank),
      .upset_o     (upset)
  );

  // Copy backdoor
  // A flip waits 1 ps, because a hierarchical write made in the time step of
  // a clock edge does not reach the voters in Verilator.
  segment_value_t copy_value[BANKS][SPEC_SEGMENTS][COPIES];
  int unsigned    request_bank;
  int unsigned    request_segment;
  int unsigned    request_index;
  int unsigned    request_bit;
  logic [COPIES-1:0] request_copies = '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SPEC_SEGMENTS; s++) begin : g_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        assign copy_value[b][s][c] = u_tree_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;

        always begin
          segment_value_t value;

          wait (request_copies[c] && request_bank == b && request_segment == s);
          #1ps;
          value = u_tree_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
          value[request_index][request_bit] = !value[request_index][request_bit];
          u_tree_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q = value;
          request_copies[c] = 1'b0;
        end
      end
    end
  end

  function automatic byte_t peek(input int unsigned b, input int unsigned item,
                                 input int unsigned copy);
    return copy_value[b][item/SPEC_SEGMENT_ITEMS][copy][item%SPEC_SEGMENT_ITEMS];
  endfunction

  // Model of the three copies and the scrub schedule
  store_model #(
      .ITEM_W(8),
      .BANKS(BANKS),
      .SEGMENTS(SPEC_SEGMENTS),
      .SEGMENT_ITEMS(SPEC_SEGMENT_ITEMS),
      .ITEMS(SPEC_ITEMS)
  ) model = new();
  int unsigned cycle_count = 0;
  flip_t       pending        [    $];
  int unsigned last_repair;
  bit          last_upset;
  int unsigned upset_cycles = 0;
  bit          pointer_flipped = 1'b0;
  bit          sweep = 1'b1;
  int unsigned sweep_position = 0;

  string       test_name;
  int unsigned errors;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void error(input string message);
    if (errors < REPORT_LIMIT) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, message);
    errors++;
  endfunction

  function automatic bit is_index(input int unsigned item);
    return item < SPEC_BIAS && item % SPEC_TREE_ITEMS < 14 && item % 2 == 0;
  endfunction

  function automatic byte_t stored_mask(input int unsigned item);
    if (item >= SPEC_ITEMS) return 8'h00;
    return is_index(item) ? 8'h0f : 8'hff;
  endfunction

  function automatic void check_bank(input int unsigned b);
    for (int unsigned t = 0; t < SPEC_TREES; t++) begin
      for (int unsigned n = 0; n < 7; n++) begin
        if (bank[b].tree[t].node[n].index !== 4'(model.vote(b, SPEC_TREE_ITEMS * t + 2 * n))) begin
          error($sformatf("bank %0d tree %0d node %0d index differs", b, t, n));
        end
        if (bank[b].tree[t].node[n].threshold !== model.vote(b, SPEC_TREE_ITEMS * t + 2 * n + 1)) begin
          error($sformatf("bank %0d tree %0d node %0d threshold differs", b, t, n));
        end
      end
      for (int unsigned l = 0; l < 8; l++) begin
        if (bank[b].tree[t].leaf[l] !== model.vote(b, SPEC_TREE_ITEMS * t + 14 + l)) begin
          error($sformatf("bank %0d tree %0d leaf %0d differs", b, t, l));
        end
      end
    end
    if (bank[b].bias !== {model.vote(b, SPEC_BIAS + 1), model.vote(b, SPEC_BIAS)}) begin
      error($sformatf("bank %0d bias differs", b));
    end
    if (bank[b].threshold !== {model.vote(b, SPEC_THRESHOLD + 1), model.vote(b, SPEC_THRESHOLD)}) begin
      error($sformatf("bank %0d decision threshold differs", b));
    end
  endfunction

  function automatic void check_outputs();
    byte_t expected;

    expected = int'(read_item) < SPEC_ITEMS ? model.vote(int'(read_bank), int'(read_item)) : '0;
    if (read_data !== expected) begin
      error($sformatf(
            "bank %0d item %0d reads %h, expected %h", read_bank, read_item, read_data, expected));
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      check_bank(b);
      for (int unsigned n = 0; n < SLOTS; n++) begin
        for (int unsigned c = 0; c < COPIES; c++) begin
          if (peek(b, n, c) !== model.copies[b][n][c]) begin
            error($sformatf(
                  "bank %0d item %0d copy %0d holds %h, expected %h", b, n, c, peek(b, n, c),
                  model.copies[b][n][c]));
          end
        end
      end
    end
  endfunction

  // A flip is repaired once the three copies agree again
  function automatic void check_repairs();
    for (int k = pending.size() - 1; k >= 0; k--) begin
      flip_t flip;
      bit agree;
      flip = pending[k];
      agree = peek(flip.bank, flip.item, 0) === peek(flip.bank, flip.item, 1)
          && peek(flip.bank, flip.item, 1) === peek(flip.bank, flip.item, 2);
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
  // Tests drive inputs and make flips just after a falling edge. The outputs
  // are checked 1 ns later, the model follows the rising edge, and the gated
  // clocks and repairs are checked 1 ns after it.
  bit          expect_upset;
  int unsigned expected_edges;
  int unsigned edges_before;
  int unsigned gated_edges = 0;

  for (genvar b = 0; b < BANKS; b++) begin : g_edge_bank
    for (genvar s = 0; s < SPEC_SEGMENTS; s++) begin : g_edge_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_edge_copy
        always @(posedge u_tree_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.gated_clock) begin
          if (rst_n) gated_edges++;
        end
      end
    end
  end

  function automatic void predict();
    model.write_valid = tree_write.valid;
    model.write_bank  = int'(tree_write.bank);
    model.write_item  = int'(tree_write.item);
    model.predict(pointer_flipped, expect_upset, expected_edges);
  endfunction

  always begin : scoreboard
    @(negedge clk);
    #1;
    if (rst_n) begin
      check_outputs();
      predict();
      if (upset !== expect_upset) error($sformatf("upset %b, expected %b", upset, expect_upset));
    end
    last_upset = upset;
    if (upset === 1'b1) upset_cycles++;
    edges_before = gated_edges;

    @(posedge clk);
    if (rst_n) model.update(tree_write.data & stored_mask(int'(tree_write.item)));
    cycle_count++;

    #1;
    if (rst_n && gated_edges - edges_before != expected_edges) begin
      error($sformatf(
            "%0d gated clock edges, expected %0d", gated_edges - edges_before, expected_edges));
    end
    tree_write = '0;
    pointer_flipped = 1'b0;
    check_repairs();
    if (sweep) begin
      sweep_position = (sweep_position + 1) % (BANKS * (SPEC_ITEMS + 2));
      read_bank = 1'(sweep_position / (SPEC_ITEMS + 2));
      read_item = bae_tree_item_t'(sweep_position % (SPEC_ITEMS + 2));
      if (read_item == bae_tree_item_t'(SPEC_ITEMS + 1)) read_item = '1;
    end
  end

  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) cycle();
  endtask

  task automatic write(input int unsigned b, input int unsigned item, input byte_t data);
    tree_write.valid = 1'b1;
    tree_write.bank  = 1'(b);
    tree_write.item  = bae_tree_item_t'(item);
    tree_write.data  = data;
    cycle();
  endtask

  task automatic read(input int unsigned b, input int unsigned item);
    sweep = 1'b0;
    read_bank = 1'(b);
    read_item = bae_tree_item_t'(item);
  endtask

  task automatic flip(input int unsigned b, input int unsigned item, input int unsigned copy,
                      input int unsigned bit_index);
    request_bank = b;
    request_segment = item / SPEC_SEGMENT_ITEMS;
    request_index = item % SPEC_SEGMENT_ITEMS;
    request_bit = bit_index;
    request_copies = COPIES'(1) << copy;
    wait (request_copies == '0);
    model.copies[b][item][copy][bit_index] = !model.copies[b][item][copy][bit_index];
    pending.push_back('{bank: b, item: item, cycle: cycle_count});
  endtask

  task automatic flip_random_bit(input int unsigned b, input int unsigned item,
                                 input int unsigned copy);
    flip(b, item, copy, $urandom_range(is_index(item) ? 3 : 7));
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
    tree_write = '0;
    pending.delete();
    pointer_flipped = 1'b0;
    model.clear();

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model.pointer = 0;
  endtask

  // Segment that the scrubber visits a given number of cycles from now
  function automatic int unsigned segment_ahead(input int unsigned distance);
    return (model.pointer + distance) % SPEC_SEGMENTS;
  endfunction

  // The last segments of a bank hold fewer items or none
  task automatic align_populated(input int unsigned distance);
    while (model.segment_items(segment_ahead(distance)) < 2) cycle();
  endtask

  function automatic int unsigned random_item_in(input int unsigned segment);
    return segment * SPEC_SEGMENT_ITEMS + $urandom_range(model.segment_items(segment) - 1);
  endfunction

  function automatic int unsigned random_item();
    return $urandom_range(SPEC_ITEMS - 1);
  endfunction

  // Gate of one copy held closed through a write cycle
  task automatic write_gate_stuck(input int unsigned copy, input int unsigned offset,
                                  input byte_t data);
    int unsigned b;
    int unsigned s;

    case (copy)
      0: begin
        b = 0;
        s = 2;
        force u_tree_store.g_bank[0].g_segment[2].u_segment.g_copy[0].u_copy.enable_i = 1'b0;
      end
      1: begin
        b = 1;
        s = 11;
        force u_tree_store.g_bank[1].g_segment[11].u_segment.g_copy[1].u_copy.enable_i = 1'b0;
      end
      default: begin
        b = 0;
        s = 27;
        force u_tree_store.g_bank[0].g_segment[27].u_segment.g_copy[2].u_copy.enable_i = 1'b0;
      end
    endcase

    model.blocked_bank = int'(b);
    model.blocked_segment = s;
    model.blocked_copy = copy;
    write(b, s * SPEC_SEGMENT_ITEMS + offset, data);
    if (last_upset !== 1'b0) error("write with a stuck gate counted as an upset");

    case (copy)
      0: release u_tree_store.g_bank[0].g_segment[2].u_segment.g_copy[0].u_copy.enable_i;
      1: release u_tree_store.g_bank[1].g_segment[11].u_segment.g_copy[1].u_copy.enable_i;
      default: release u_tree_store.g_bank[0].g_segment[27].u_segment.g_copy[2].u_copy.enable_i;
    endcase
    model.blocked_bank = -1;

    // The stale copy counts as flipped from the cycle after the write
    pending.push_back('{bank: b, item: s * SPEC_SEGMENT_ITEMS + offset, cycle: cycle_count});
  endtask

  task automatic flip_pointer(input int unsigned copy, input int unsigned bit_index);
    #1ps;
    case (copy)
      0: u_tree_store.u_scrub_pointer.g_copy[0].u_copy.q_q[bit_index] ^= 1'b1;
      1: u_tree_store.u_scrub_pointer.g_copy[1].u_copy.q_q[bit_index] ^= 1'b1;
      default: u_tree_store.u_scrub_pointer.g_copy[2].u_copy.q_q[bit_index] ^= 1'b1;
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
    if (BANK_ITEMS != SPEC_ITEMS || TREES != SPEC_TREES) error("bank size differs");
    reset_store();
    cycles(2 * SPEC_SEGMENTS);
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank[b] !== '0) error($sformatf("bank %0d not clear after reset", b));
    end
    if (upset_cycles != 0) error("upset after reset");
    end_test();
  endtask

  task automatic test_write_readback();
    byte_t       written[BANKS][SPEC_ITEMS];
    int unsigned order  [SPEC_ITEMS];

    begin_test("write_readback");
    foreach (order[k]) order[k] = k;
    for (int unsigned b = 0; b < BANKS; b++) begin
      order.shuffle();
      foreach (order[k]) begin
        written[b][order[k]] = byte_t'($urandom);
        write(b, order[k], written[b][order[k]]);
      end
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned n = 0; n < SPEC_ITEMS; n++) begin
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
    cycles(BANKS * (SPEC_ITEMS + 2));
    end_test();
  endtask

  task automatic test_item_map();
    int unsigned tree;
    int unsigned last;

    begin_test("item_map");
    tree = $urandom_range(SPEC_TREES - 1);
    last = SPEC_TREES - 1;

    // Node 5 of a tree: index 0xA7 keeps 0x7, threshold -3
    write(0, SPEC_TREE_ITEMS * tree + 10, 8'ha7);
    write(0, SPEC_TREE_ITEMS * tree + 11, 8'hfd);
    write(0, SPEC_TREE_ITEMS * tree + 14 + 6, 8'h80);
    write(1, SPEC_TREE_ITEMS * last + 12, 8'hff);
    write(1, SPEC_TREE_ITEMS * last + 21, 8'h7f);
    write(1, SPEC_BIAS, 8'h34);
    write(1, SPEC_BIAS + 1, 8'h92);
    write(1, SPEC_THRESHOLD, 8'h01);
    write(1, SPEC_THRESHOLD + 1, 8'h80);
    cycle();

    if (bank[0].tree[tree].node[5].index !== 4'h7) error("index keeps more than its low 4 bits");
    if (bank[0].tree[tree].node[5].threshold !== -8'sd3) error("node threshold");
    if (bank[0].tree[tree].leaf[6] !== -8'sd128) error("leaf");
    if (bank[1].tree[last].node[6].index !== 4'hf) error("index of the last node");
    if (bank[1].tree[last].leaf[7] !== 8'sd127) error("last leaf");
    if (bank[1].bias !== 16'sh9234) error("bias");
    if (bank[1].threshold !== -16'sd32767) error("decision threshold");
    read(0, SPEC_TREE_ITEMS * tree + 10);
    cycle();
    if (read_data !== 8'h07) error("index readback not zero-extended");
    end_test();
  endtask

  task automatic test_unmapped_writes();
    int unsigned upsets_before;

    begin_test("unmapped_writes");
    upsets_before = upset_cycles;
    for (int unsigned k = 0; k < 64; k++) begin
      int unsigned item;
      item = k < 8 ? SPEC_ITEMS + k : $urandom_range(WINDOW - 1, SPEC_ITEMS);
      write(k % 2, item, byte_t'($urandom));
      read(k % 2, item);
      cycle();
      if (read_data !== 8'h00) error($sformatf("unmapped item %0d reads %h", item, read_data));
    end

    // Write strobe low
    repeat (32) begin
      tree_write.valid = 1'b0;
      tree_write.bank  = 1'($urandom);
      tree_write.item  = bae_tree_item_t'(random_item());
      tree_write.data  = byte_t'($urandom);
      cycle();
    end
    if (upset_cycles != upsets_before) error("ignored write counted as an upset");
    end_test();
  endtask

  task automatic test_scrub_timing();
    begin_test("scrub_timing");
    for (int unsigned c = 0; c < COPIES; c++) begin
      for (int unsigned distance = 0; distance < SPEC_SEGMENTS; distance++) begin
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

  task automatic test_write_over_flip();
    int unsigned s;
    int unsigned first;
    int unsigned last;
    int unsigned upsets_before;

    begin_test("write_over_flip");

    // Other item of the segment
    align_populated(12);
    s = segment_ahead(12);
    first = s * SPEC_SEGMENT_ITEMS;
    last = first + model.segment_items(s) - 1;
    flip_random_bit(0, first, 1);
    cycle();
    if (last_upset !== 1'b0) error("upset before the write");
    write(0, last, 8'h5a);
    if (last_upset !== 1'b1) error("write over a flipped copy not counted");
    if (pending.size() != 0) error("write left the flip in place");
    upsets_before = upset_cycles;
    cycles(SPEC_SEGMENTS);
    if (upset_cycles != upsets_before) error("flip counted again by the scrubber");

    // Flipped item itself
    align_populated(8);
    s = segment_ahead(8);
    first = s * SPEC_SEGMENT_ITEMS;
    flip_random_bit(1, first, 2);
    write(1, first, 8'hc3);
    if (last_upset !== 1'b1) error("write to a flipped item not counted");
    read(1, first);
    cycle();
    if (read_data !== (8'hc3 & stored_mask(first))) error("written value lost");

    // Same segment of the other bank
    align_populated(8);
    s = segment_ahead(8);
    first = s * SPEC_SEGMENT_ITEMS;
    flip_random_bit(0, first, 0);
    write(1, first, 8'h3c);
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
    first = s * SPEC_SEGMENT_ITEMS;
    last = first + model.segment_items(s) - 1;
    flip_random_bit(1, first, 0);
    wait_for_visit(s);
    write(1, last, 8'h96);
    if (last_upset !== 1'b1) error("scrub with a write not counted");
    if (pending.size() != 0) error("flip not repaired");
    read(1, last);
    cycle();
    if (read_data !== (8'h96 & stored_mask(last))) error("written value lost");

    // Flipped item written in the visit
    align_populated(5);
    s = segment_ahead(5);
    first = s * SPEC_SEGMENT_ITEMS;
    flip_random_bit(0, first, 1);
    wait_for_visit(s);
    write(0, first, 8'he1);
    if (last_upset !== 1'b1) error("scrub with a write not counted");
    read(0, first);
    cycle();
    if (read_data !== (8'he1 & stored_mask(first))) error("written value lost");

    // Both banks and a write elsewhere, one count
    align_populated(5);
    s = segment_ahead(5);
    first = s * SPEC_SEGMENT_ITEMS;
    flip_random_bit(0, first, 2);
    flip_random_bit(1, first + 1, 0);
    wait_for_visit(s);
    upsets_before = upset_cycles;
    write(1, random_item_in((s + 7) % (SPEC_SEGMENTS - 2)), 8'h7e);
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
      byte_t       data;

      b = c == 1 ? 1 : 0;
      n = (c == 0 ? 2 : c == 1 ? 11 : 27) * SPEC_SEGMENT_ITEMS;
      offset = $urandom_range(SPEC_SEGMENT_ITEMS - 1);
      data = model.vote(b, n + offset) ^ stored_mask(n + offset);
      upsets_before = upset_cycles;
      write_gate_stuck(c, offset, data);
      read(b, n + offset);
      cycle();
      if (read_data !== data)
        error($sformatf("copy %0d stuck: reads %h, expected %h", c, read_data, data));
      if (peek(b, n + offset, c) === data) error("stuck gate let the write through");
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

      flip_pointer(c, (c + 1) % 5);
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
        tree_write.valid = 1'b1;
        tree_write.bank  = 1'($urandom);
        tree_write.item  = bae_tree_item_t'($urandom_range(SPEC_ITEMS + 8));
        tree_write.data  = byte_t'($urandom);
      end

      if ($urandom_range(15) == 0) begin
        int unsigned b;
        int unsigned n;
        b = $urandom_range(1);
        n = random_item();
        if (!model.mismatch(b, n / SPEC_SEGMENT_ITEMS)) flip_random_bit(b, n, $urandom_range(2));
      end

      cycle();
    end
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    int unsigned n;

    begin_test("reset_in_traffic");
    repeat (50) begin
      tree_write.valid = 1'b1;
      tree_write.bank  = 1'($urandom);
      tree_write.item  = bae_tree_item_t'(random_item());
      tree_write.data  = byte_t'($urandom);
      cycle();
    end
    flip_random_bit(0, random_item_in(2), 1);
    reset_store();
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank[b] !== '0) error($sformatf("bank %0d not clear after reset", b));
    end

    n = random_item();
    write(1, n, 8'hd2);
    read(1, n);
    cycle();
    if (read_data !== (8'hd2 & stored_mask(n))) error("write in the first cycle after reset lost");

    // Segment 0 is visited in the first cycle after the release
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
    test_item_map();
    test_unmapped_writes();
    test_scrub_timing();
    test_write_over_flip();
    test_write_during_scrub();
    test_stuck_gate();
    test_pointer_upset();
    test_random_traffic();
    test_reset_in_traffic();

    $display("tree store: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tree store unit test failed");
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "tree store unit test timed out");
  end

endmodule
