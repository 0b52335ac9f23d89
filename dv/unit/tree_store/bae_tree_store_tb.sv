// Tree store unit testbench
module bae_tree_store_tb;
  import bae_classifier_pkg::*;
  import bae_store_model_pkg::*;

  localparam string BENCH_NAME = "tree store";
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
  localparam int unsigned WINDOW = 4096;

  // Scrub segments and bench settings
  localparam int unsigned STORE_SEGMENTS = SPEC_SEGMENTS;
  localparam int unsigned STORE_SEGMENT_ITEMS = SPEC_SEGMENT_ITEMS;
  localparam int unsigned STORE_ITEMS = SPEC_ITEMS;
  localparam int unsigned SWEEP_SPAN = SPEC_ITEMS + 2;
  localparam int unsigned RANDOM_WRITE_LAST = SPEC_ITEMS + 8;
  localparam int unsigned STUCK_SEGMENT_0 = 2;
  localparam int unsigned STUCK_SEGMENT_1 = 11;
  localparam int unsigned STUCK_SEGMENT_2 = 27;
  localparam int unsigned POINTER_FIRST_BIT = 1;

  // The stale copy counts as flipped from the cycle after the write
  localparam int unsigned STALE_COPY_START = 1;

  typedef logic [7:0] byte_t;
  typedef byte_t item_t;
  typedef bae_tree_item_t item_addr_t;

  localparam item_t WRITE_DATA[7] = '{8'h5a, 8'hc3, 8'h3c, 8'h96, 8'he1, 8'h7e, 8'hd2};

  // Design
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b1;
  bae_tree_write_t                  item_write = '0;
  logic                             read_bank = 1'b0;
  bae_tree_item_t                   read_item = '0;
  byte_t                            read_data;
  bae_tree_bank_t  [     BANKS-1:0] bank;
  logic                             upset;

  always #5 clk = !clk;

  if (1) begin : dut
    bae_tree_store u_tree_store (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .tree_write_i(item_write),
        .read_bank_i (read_bank),
        .read_item_i (read_item),
        .read_data_o (read_data),
        .bank_o      (bank),
        .upset_o     (upset)
    );
  end

  bae_tree_backdoor u_backdoor ();

  // Scoreboard and common tests
`define BAE_STORE_PATH dut.u_tree_store
`include "bae_store_bench.svh"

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

  function automatic bit size_matches();
    return BANK_ITEMS == SPEC_ITEMS && TREES == SPEC_TREES;
  endfunction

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
      item_write.valid = 1'b0;
      item_write.bank  = 1'($urandom);
      item_write.item  = bae_tree_item_t'(random_item());
      item_write.data  = byte_t'($urandom);
      cycle();
    end
    if (upset_cycles != upsets_before) error("ignored write counted as an upset");
    end_test();
  endtask

  // Group gates
  // A held enable is forced, and a latch flip is deposited on the gate's
  // latch in the clock-high phase, where the latch holds its value.
  logic [BANKS-1:0][COPIES-1:0] group_held_low = '0;
  logic [BANKS-1:0][COPIES-1:0] group_held_high = '0;
  logic [BANKS-1:0][COPIES-1:0] group_latch_flip = '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_group_bank
    for (genvar c = 0; c < COPIES; c++) begin : g_group_copy
      always @(group_held_low[b][c] or group_held_high[b][c]) begin
        if (group_held_low[b][c]) begin
          force dut.u_tree_store.u_banks.g_bank[b].g_grouped.g_clock[c].u_group.enable = 1'b0;
        end else if (group_held_high[b][c]) begin
          force dut.u_tree_store.u_banks.g_bank[b].g_grouped.g_clock[c].u_group.enable = 1'b1;
        end else begin
          release dut.u_tree_store.u_banks.g_bank[b].g_grouped.g_clock[c].u_group.enable;
        end
      end

      always @(posedge group_latch_flip[b][c]) begin
        dut.u_tree_store.u_banks.g_bank[b].g_grouped.g_clock[c].u_group.u_gate.enable_latched = 1'b1;
        group_latch_flip[b][c] = 1'b0;
      end
    end
  end

  // Copy c of segment s as the early edge of a flipped group latch loads it
  function automatic void load_copy_early(input int unsigned b, input int unsigned s,
                                          input int unsigned c);
    for (int unsigned n = s * STORE_SEGMENT_ITEMS; n < (s + 1) * STORE_SEGMENT_ITEMS; n++) begin
      if (item_write.valid && int'(item_write.bank) == b && int'(item_write.item) == n) begin
        model.copies[b][n][c] = item_write.data & stored_mask(n);
      end else begin
        model.copies[b][n][c] = model.vote(b, n);
      end
    end
  endfunction

  function automatic int unsigned pending_index(input int unsigned b, input int unsigned item);
    foreach (pending[k]) begin
      if (pending[k].bank == b && pending[k].item == item) return k;
    end
    error($sformatf("no pending flip of bank %0d item %0d", b, item));
    return 0;
  endfunction

  // Group held closed, with the model told which copy misses its edge
  function automatic void close_group(input int unsigned b, input int unsigned s,
                                      input int unsigned c);
    group_held_low[b][c] = 1'b1;
    model.blocked_bank = int'(b);
    model.blocked_segment = s;
    model.blocked_copy = c;
  endfunction

  function automatic void release_group(input int unsigned b, input int unsigned c);
    group_held_low[b][c] = 1'b0;
    model.blocked_bank = -1;
  endfunction

  // A closed group leaves copy c of the written item stale, and the scrubber
  // repairs it and counts it once
  task automatic test_group_closed_write();
    begin_test("group_closed_write");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned s;
      int unsigned n;
      int unsigned upsets_before;
      item_t       data;

      b = (c + 1) % BANKS;
      align_populated(16);
      s = segment_ahead(16);
      n = random_item_in(s);
      data = model.vote(b, n) ^ stored_mask(n);
      upsets_before = upset_cycles;

      close_group(b, s, c);
      write(b, n, data);
      if (last_upset !== 1'b0) error("write with a closed group counted as an upset");
      release_group(b, c);
      pending.push_back('{bank: b, item: n, cycle: cycle_count - 1 + STALE_COPY_START});

      read(b, n);
      cycle();
      if (read_data !== data)
        error($sformatf("group %0d closed: reads %h, expected %h", c, read_data, data));
      if (u_backdoor.peek(b, n, c) === data) error("closed group let the write through");
      drain();
      if (upset_cycles - upsets_before != 1) error("repair after a closed group not counted once");
    end
    end_test();
  endtask

  // A group closed in the repair visit keeps the flip to the next visit, which
  // counts it a second time
  task automatic test_group_closed_repair();
    begin_test("group_closed_repair");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned s;
      int unsigned n;
      int unsigned flip_cycle;
      int unsigned upsets_before;

      b = c % BANKS;
      align_populated(6);
      s = segment_ahead(6);
      n = random_item_in(s);
      upsets_before = upset_cycles;
      flip_cycle = cycle_count;
      flip_random_bit(b, n, c);
      wait_for_visit(s);

      close_group(b, s, c);
      cycle();
      if (last_upset !== 1'b1) error("visit with a closed group not counted");
      release_group(b, c);
      pending[pending_index(b, n)].cycle = cycle_count;

      drain();
      if (cycle_count - flip_cycle > 2 * STORE_SEGMENTS) error("flip outlived two visits");
      if (upset_cycles - upsets_before != 2) error("flip behind a closed group not counted twice");
    end
    end_test();
  endtask

  // A group latch that flips to 1 in the clock-high phase clocks copy c of a
  // segment whose enable was set after the rising edge. In a repair visit the
  // copy is repaired half a cycle early and not counted. In a write cycle it
  // takes the written value early and the write is counted as a correction.
  task automatic test_group_latch_flip();
    begin_test("group_latch_flip");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned s;
      int unsigned n;
      int unsigned upsets_before;
      item_t       data;

      // Repair visit
      b = c % BANKS;
      align_populated(6);
      s = segment_ahead(6);
      n = random_item_in(s);
      flip_random_bit(b, n, c);
      wait_for_visit((s + STORE_SEGMENTS - 1) % STORE_SEGMENTS);
      upsets_before = upset_cycles;
      @(posedge clk);
      #2;
      group_latch_flip[b][c] = 1'b1;
      #1;
      load_copy_early(b, s, c);
      if (u_backdoor.peek(b, n, c) !== model.vote(b, n))
        error("early edge did not repair the copy");
      cycle();
      cycle();
      if (pending.size() != 0) error("flip not repaired by the early edge");
      if (upset_cycles != upsets_before) error("early repair counted");

      // Write cycle, with the write arriving after the rising edge
      b = (c + 1) % BANKS;
      align_populated(12);
      s = segment_ahead(12);
      n = random_item_in(s);
      data = model.vote(b, n) ^ stored_mask(n);
      upsets_before = upset_cycles;
      @(posedge clk);
      #2;
      item_write.valid = 1'b1;
      item_write.bank  = 1'(b);
      item_write.item  = item_addr_t'(n);
      item_write.data  = data;
      #1;
      group_latch_flip[b][c] = 1'b1;
      #1;
      load_copy_early(b, s, c);
      if (u_backdoor.peek(b, n, c) !== data) error("early edge did not load the write");
      cycle();
      cycle();
      read(b, n);
      cycle();
      if (read_data !== data) error("write lost after an early edge");
      if (upset_cycles - upsets_before != 1) error("write after an early edge not counted once");
    end
    end_test();
  endtask

  // A group held open loads nothing, because the copy gates behind it stay
  // closed, and writes and repairs go on as before
  task automatic test_group_open();
    begin_test("group_open");
    for (int unsigned c = 0; c < COPIES; c++) begin
      int unsigned b;
      int unsigned n;

      b = c % BANKS;
      group_held_high[b][c] = 1'b1;
      cycles(STORE_SEGMENTS);
      n = random_item();
      write(b, n, item_t'($urandom));
      n = random_item();
      flip_random_bit(b, n, (c + 1) % COPIES);
      drain();
      cycles(STORE_SEGMENTS);
      group_held_high[b][c] = 1'b0;
      cycle();
    end
    end_test();
  endtask

  task automatic run_store_tests();
    test_item_map();
    test_unmapped_writes();
    test_group_closed_write();
    test_group_closed_repair();
    test_group_latch_flip();
    test_group_open();
  endtask

endmodule
