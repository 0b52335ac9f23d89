// Scoreboard and common tests of the weight store and tree store benches

typedef struct {
  int unsigned bank;
  int unsigned item;
  int unsigned cycle;
} flip_t;

// Model of the three copies and the scrub schedule
store_model #(
    .ITEM_W($bits(item_t)),
    .BANKS(BANKS),
    .SEGMENTS(STORE_SEGMENTS),
    .SEGMENT_ITEMS(STORE_SEGMENT_ITEMS),
    .ITEMS(STORE_ITEMS)
) model = new();
int unsigned cycle_count = 0;
flip_t       pending        [$];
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

function automatic void check_outputs();
  item_t expected;

  expected = int'(read_item) < STORE_ITEMS ? model.vote(int'(read_bank), int'(read_item)) : '0;
  if (read_data !== expected) begin
    error($sformatf(
          "bank %0d item %0d reads %h, expected %h", read_bank, read_item, read_data, expected));
  end

  for (int unsigned b = 0; b < BANKS; b++) begin
    check_bank(b);
    for (int unsigned n = 0; n < STORE_SEGMENTS * STORE_SEGMENT_ITEMS; n++) begin
      for (int unsigned c = 0; c < COPIES; c++) begin
        item_t held;
        held = u_backdoor.peek(b, n, c);
        if (held !== model.copies[b][n][c]) begin
          error($sformatf(
                "bank %0d item %0d copy %0d holds %h, expected %h", b, n, c, held,
                model.copies[b][n][c]));
        end
      end
    end
  end
endfunction

function automatic void check_cleared();
  for (int unsigned b = 0; b < BANKS; b++) begin
    if ((|bank[b]) !== 1'b0) error($sformatf("bank %0d not clear after reset", b));
  end
endfunction

// A flip is repaired once the three copies agree again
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

// Gated clock edges
int unsigned gated_edges = 0;

for (genvar b = 0; b < BANKS; b++) begin : g_edge_bank
  for (genvar s = 0; s < STORE_SEGMENTS; s++) begin : g_edge_segment
    for (genvar c = 0; c < COPIES; c++) begin : g_edge_copy
      always @(posedge `BAE_STORE_PATH.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.gated_clock) begin
        if (rst_n) gated_edges++;
      end
    end
  end
end

// Scoreboard
// Tests drive inputs and make flips just after a falling edge. The outputs
// are checked 1 ns later, the model follows the rising edge, and the gated
// clocks and repairs are checked 1 ns after it.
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

  // The sweep reads every item, the addresses past the map and the last address
  if (sweep) begin
    sweep_position = (sweep_position + 1) % (BANKS * SWEEP_SPAN);
    read_bank = 1'(sweep_position / SWEEP_SPAN);
    read_item = sweep_position % SWEEP_SPAN == SWEEP_SPAN - 1 ? '1 :
        item_addr_t'(sweep_position % SWEEP_SPAN);
  end
end

task automatic cycle();
  @(negedge clk);
endtask

task automatic cycles(input int unsigned count);
  repeat (count) cycle();
endtask

task automatic write(input int unsigned b, input int unsigned item, input item_t data);
  item_write.valid = 1'b1;
  item_write.bank  = 1'(b);
  item_write.item  = item_addr_t'(item);
  item_write.data  = data;
  cycle();
endtask

task automatic read(input int unsigned b, input int unsigned item);
  sweep = 1'b0;
  read_bank = 1'(b);
  read_item = item_addr_t'(item);
endtask

task automatic flip(input int unsigned b, input int unsigned item, input int unsigned copy,
                    input int unsigned bit_index);
  u_backdoor.flip(b, item, copy, bit_index);
  model.copies[b][item][copy] ^= item_t'(1) << bit_index;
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
  return (model.pointer + distance) % STORE_SEGMENTS;
endfunction

// Segments at the end of the map hold fewer items or none
task automatic align_populated(input int unsigned distance);
  while (model.segment_items(segment_ahead(distance)) < 2) cycle();
endtask

function automatic int unsigned random_item_in(input int unsigned segment);
  return segment * STORE_SEGMENT_ITEMS + $urandom_range(model.segment_items(segment) - 1);
endfunction

function automatic int unsigned random_item();
  return $urandom_range(STORE_ITEMS - 1);
endfunction

function automatic int unsigned stuck_segment(input int unsigned copy);
  return copy == 0 ? STUCK_SEGMENT_0 : copy == 1 ? STUCK_SEGMENT_1 : STUCK_SEGMENT_2;
endfunction

// Gate of one copy held closed through a write cycle
task automatic write_gate_stuck(input int unsigned copy, input int unsigned offset,
                                input item_t data);
  int unsigned b;
  int unsigned s;

  b = copy == 1 ? 1 : 0;
  s = stuck_segment(copy);
  case (copy)
    0: force `BAE_STORE_PATH.u_banks.g_bank[0].g_segment[STUCK_SEGMENT_0].u_segment.g_copy[0].u_copy.enable_i = 1'b0;
    1: force `BAE_STORE_PATH.u_banks.g_bank[1].g_segment[STUCK_SEGMENT_1].u_segment.g_copy[1].u_copy.enable_i = 1'b0;
    default:
    force `BAE_STORE_PATH.u_banks.g_bank[0].g_segment[STUCK_SEGMENT_2].u_segment.g_copy[2].u_copy.enable_i = 1'b0;
  endcase

  model.blocked_bank = int'(b);
  model.blocked_segment = s;
  model.blocked_copy = copy;
  write(b, s * STORE_SEGMENT_ITEMS + offset, data);
  if (last_upset !== 1'b0) error("write with a stuck gate counted as an upset");

  case (copy)
    0: release `BAE_STORE_PATH.u_banks.g_bank[0].g_segment[STUCK_SEGMENT_0].u_segment.g_copy[0].u_copy.enable_i;
    1: release `BAE_STORE_PATH.u_banks.g_bank[1].g_segment[STUCK_SEGMENT_1].u_segment.g_copy[1].u_copy.enable_i;
    default:
    release `BAE_STORE_PATH.u_banks.g_bank[0].g_segment[STUCK_SEGMENT_2].u_segment.g_copy[2].u_copy.enable_i;
  endcase
  model.blocked_bank = -1;
  pending.push_back('{bank: b, item: s * STORE_SEGMENT_ITEMS + offset,
                      cycle: cycle_count - 1 + STALE_COPY_START});
endtask

// The 1 ps wait is the backdoor's workaround for Verilator missing the
// voter update after a hierarchical write in a clock edge's time step
task automatic flip_pointer(input int unsigned copy, input int unsigned bit_index);
  #1ps;
  case (copy)
    0: `BAE_STORE_PATH.u_banks.u_scrub_pointer.g_copy[0].u_copy.q_q[bit_index] ^= 1'b1;
    1: `BAE_STORE_PATH.u_banks.u_scrub_pointer.g_copy[1].u_copy.q_q[bit_index] ^= 1'b1;
    default: `BAE_STORE_PATH.u_banks.u_scrub_pointer.g_copy[2].u_copy.q_q[bit_index] ^= 1'b1;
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
  if (!size_matches()) error("store size differs from the specification");
  reset_store();
  cycles(2 * STORE_SEGMENTS);
  check_cleared();
  if (upset_cycles != 0) error("upset after reset");
  end_test();
endtask

task automatic test_write_readback();
  item_t       written[BANKS][STORE_ITEMS];
  int unsigned order  [STORE_ITEMS];

  begin_test("write_readback");
  foreach (order[k]) order[k] = k;
  for (int unsigned b = 0; b < BANKS; b++) begin
    order.shuffle();
    foreach (order[k]) begin
      written[b][order[k]] = item_t'($urandom);
      write(b, order[k], written[b][order[k]]);
    end
  end

  for (int unsigned b = 0; b < BANKS; b++) begin
    for (int unsigned n = 0; n < STORE_ITEMS; n++) begin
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

task automatic test_scrub_timing();
  begin_test("scrub_timing");
  for (int unsigned c = 0; c < COPIES; c++) begin
    for (int unsigned distance = 0; distance < STORE_SEGMENTS; distance++) begin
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
  first = s * STORE_SEGMENT_ITEMS;
  last = first + model.segment_items(s) - 1;
  flip_random_bit(0, first, 1);
  cycle();
  if (last_upset !== 1'b0) error("upset before the write");
  write(0, last, WRITE_DATA[0]);
  if (last_upset !== 1'b1) error("write over a flipped copy not counted");
  if (pending.size() != 0) error("write left the flip in place");
  upsets_before = upset_cycles;
  cycles(STORE_SEGMENTS);
  if (upset_cycles != upsets_before) error("flip counted again by the scrubber");

  // Flipped item itself
  align_populated(8);
  s = segment_ahead(8);
  first = s * STORE_SEGMENT_ITEMS;
  flip_random_bit(1, first, 2);
  write(1, first, WRITE_DATA[1]);
  if (last_upset !== 1'b1) error("write to a flipped item not counted");
  read(1, first);
  cycle();
  if (read_data !== (WRITE_DATA[1] & stored_mask(first))) error("written value lost");

  // Same segment of the other bank
  align_populated(8);
  s = segment_ahead(8);
  first = s * STORE_SEGMENT_ITEMS;
  flip_random_bit(0, first, 0);
  write(1, first, WRITE_DATA[2]);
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
  first = s * STORE_SEGMENT_ITEMS;
  last = first + model.segment_items(s) - 1;
  flip_random_bit(1, first, 0);
  wait_for_visit(s);
  write(1, last, WRITE_DATA[3]);
  if (last_upset !== 1'b1) error("scrub with a write not counted");
  if (pending.size() != 0) error("flip not repaired");
  read(1, last);
  cycle();
  if (read_data !== (WRITE_DATA[3] & stored_mask(last))) error("written value lost");

  // Flipped item written in the visit
  align_populated(5);
  s = segment_ahead(5);
  first = s * STORE_SEGMENT_ITEMS;
  flip_random_bit(0, first, 1);
  wait_for_visit(s);
  write(0, first, WRITE_DATA[4]);
  if (last_upset !== 1'b1) error("scrub with a write not counted");
  read(0, first);
  cycle();
  if (read_data !== (WRITE_DATA[4] & stored_mask(first))) error("written value lost");

  // Both banks and a write elsewhere, one count
  align_populated(5);
  s = segment_ahead(5);
  first = s * STORE_SEGMENT_ITEMS;
  flip_random_bit(0, first, 2);
  flip_random_bit(1, first + 1, 0);
  wait_for_visit(s);
  upsets_before = upset_cycles;
  write(1, random_item_in((s + 7) % (STORE_SEGMENTS - 2)), WRITE_DATA[5]);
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
    item_t       data;

    b = c == 1 ? 1 : 0;
    n = stuck_segment(c) * STORE_SEGMENT_ITEMS;
    offset = $urandom_range(STORE_SEGMENT_ITEMS - 1);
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

    flip_pointer(c, (c + POINTER_FIRST_BIT) % $clog2(STORE_SEGMENTS));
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
      item_write.item  = item_addr_t'($urandom_range(RANDOM_WRITE_LAST));
      item_write.data  = item_t'($urandom);
    end

    if ($urandom_range(15) == 0) begin
      int unsigned b;
      int unsigned n;
      b = $urandom_range(1);
      n = random_item();
      if (!model.mismatch(b, n / STORE_SEGMENT_ITEMS)) flip_random_bit(b, n, $urandom_range(2));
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
    item_write.item  = item_addr_t'(random_item());
    item_write.data  = item_t'($urandom);
    cycle();
  end
  flip_random_bit(0, random_item_in(2), 1);
  reset_store();
  check_cleared();

  n = random_item();
  write(1, n, WRITE_DATA[6]);
  read(1, n);
  cycle();
  if (read_data !== (WRITE_DATA[6] & stored_mask(n))) begin
    error("write in the first cycle after reset lost");
  end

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
  run_store_tests();
  test_scrub_timing();
  test_write_over_flip();
  test_write_during_scrub();
  test_stuck_gate();
  test_pointer_upset();
  test_random_traffic();
  test_reset_in_traffic();

  $display("%s: %0d passed, %0d failed", BENCH_NAME, passed, failed);
  if (failed != 0) $fatal(1, "%s unit test failed", BENCH_NAME);
  $finish;
end

initial begin
  #10ms;
  $fatal(1, "%s unit test timed out", BENCH_NAME);
end
