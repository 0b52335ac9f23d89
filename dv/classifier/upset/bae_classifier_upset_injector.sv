// Upset injection into the protected copies of the classifier
module bae_classifier_upset_injector
  import bae_classifier_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input int   cycle_i,
    input int   cycles_i
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned CORRECTION_LIMIT = 64;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned ITEM_BITS = 8;
  localparam int unsigned SPREAD_CYCLES = 8;
  localparam longint unsigned DEFAULT_SEED = 64'd1;

  // Repair times of the protection: a self-correcting register at the next
  // edge, a reset synchronizer copy within two cycles, a tree copy at the
  // next scrub visit of its segment
  localparam int unsigned REGISTER_LIMIT = 1;
  localparam int unsigned SYNCHRONIZER_LIMIT = 2;
  localparam int unsigned ITEM_LIMIT = SCRUB_SEGMENTS;
  localparam string RESET_SYNCHRONIZER = "u_reset.";

  typedef logic [ITEM_BITS-1:0] stored_item_t;

  `include "bae_classifier_upset_targets.svh"

  typedef enum logic {
    UPSET_REGISTER,
    UPSET_ITEM
  } upset_kind_e;

  // target is a register or a segment group, slot the item within the segment
  typedef struct {
    upset_kind_e kind;
    int unsigned target;
    int unsigned slot;
    int unsigned copy;
    int unsigned bit_index;
    int          cycle;
  } upset_t;

  upset_t          outstanding        [             $];
  upset_t          requests           [             $];
  int              request_cycles     [             $];
  int unsigned     register_order     [             $];
  int unsigned     segment_order      [             $];
  int unsigned     register_hits      [     REGISTERS];
  int unsigned     segment_hits       [SEGMENT_GROUPS];
  int unsigned     worst_register     [     REGISTERS];
  int unsigned     period = 0;
  longint unsigned random_state;
  int              log_file = 0;
  int              due = -1;
  int              base = 0;
  int unsigned     ready_cycles = 0;
  int unsigned     random_flips = 0;
  int unsigned     register_flips = 0;
  int unsigned     item_flips = 0;
  int unsigned     worst_item = 0;
  int unsigned     failures = 0;

  // Seeded generator (xorshift64*), so a run is repeatable whatever the simulator seed
  function automatic int unsigned draw(input int unsigned range);
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return int'(((random_state * 64'h2545_F491_4F6C_DD1D) >> 32) % 64'(range));
  endfunction

  function automatic void fail(input string message);
    failures++;
    $display("%%Error: classifier upset injector, cycle %0d: %s", cycle_i, message);
  endfunction

  // Bits of an item as the bank item map stores them: 4 for a feature index,
  // 8 for the rest, none past the last item
  function automatic int unsigned stored_bits(input int unsigned item);
    if (item >= BANK_ITEMS) return 0;
    if (item < ITEM_BIAS_LOW && item % TREE_ITEMS < TREE_LEAF_ITEM && item % 2 == 0) return INDEX_W;
    return ITEM_BITS;
  endfunction

  function automatic int unsigned item_of(input upset_t upset);
    return segment_first_item(upset.target) + upset.slot;
  endfunction

  function automatic int unsigned segment_bits(input int unsigned segment);
    int unsigned bits = 0;

    for (int i = 0; i < ITEMS_PER_SCRUB_SEGMENT; i++) begin
      bits += stored_bits(segment_first_item(segment) + i);
    end
    return bits;
  endfunction

  // Copy value and its vote
  function automatic logic corrected(input upset_t upset);
    register_value_t registers[COPIES];
    stored_item_t    items    [COPIES];
    segment_value_t  segment;

    if (upset.kind == UPSET_REGISTER) begin
      for (int c = 0; c < COPIES; c++) registers[c] = register_copy(upset.target, c);
      return registers[upset.copy] == ((registers[0] & registers[1]) | (registers[1] & registers[2])
                                       | (registers[2] & registers[0]));
    end
    for (int c = 0; c < COPIES; c++) begin
      segment  = segment_copy(upset.target, c);
      items[c] = segment[upset.slot];
    end
    return items[upset.copy] == ((items[0] & items[1]) | (items[1] & items[2]) | (items[2] & items[0]));
  endfunction

  function automatic int unsigned repair_limit(input upset_t upset);
    string name;

    if (upset.kind == UPSET_ITEM) return ITEM_LIMIT;
    name = register_name(upset.target);
    if (name.substr(0, RESET_SYNCHRONIZER.len() - 1) == RESET_SYNCHRONIZER)
      return SYNCHRONIZER_LIMIT;
    return REGISTER_LIMIT;
  endfunction

  function automatic logic busy(input upset_kind_e kind, input int unsigned target);
    foreach (outstanding[i]) begin
      if (outstanding[i].kind == kind && outstanding[i].target == target) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string describe(input upset_t upset);
    if (upset.kind == UPSET_REGISTER) begin
      return $sformatf("register %s %0d %0d", register_name(upset.target), upset.copy,
                       upset.bit_index);
    end
    return $sformatf(
        "item %0d %0d %0d %0d",
        segment_bank(
            upset.target
        ),
        item_of(
            upset
        ),
        upset.copy,
        upset.bit_index
    );
  endfunction

  // Targets are taken from shuffled lists of every register and every
  // segment that stores bits, so that a run of a few hundred flips reaches
  // every protected group. Registers and segments take turns, because item
  // bits outnumber register bits many times over.
  function automatic void shuffle(ref int unsigned order[$]);
    for (int i = order.size() - 1; i > 0; i--) begin
      int unsigned j = draw(i + 1);
      int unsigned swap = order[i];

      order[i] = order[j];
      order[j] = swap;
    end
  endfunction

  function automatic int unsigned next_target(input upset_kind_e kind);
    int unsigned target;

    if (kind == UPSET_REGISTER) begin
      if (register_order.size() == 0) begin
        for (int r = 0; r < REGISTERS; r++) register_order.push_back(r);
        shuffle(register_order);
      end
      target = register_order.pop_front();
    end else begin
      if (segment_order.size() == 0) begin
        for (int s = 0; s < SEGMENT_GROUPS; s++) begin
          if (segment_bits(s) != 0) segment_order.push_back(s);
        end
        shuffle(segment_order);
      end
      target = segment_order.pop_front();
    end
    return target;
  endfunction

  function automatic upset_t random_upset();
    upset_t upset;

    upset.kind = (random_flips % 2 == 0) ? UPSET_REGISTER : UPSET_ITEM;
    do upset.target = next_target(upset.kind); while (busy(upset.kind, upset.target));
    upset.copy = draw(COPIES);
    if (upset.kind == UPSET_REGISTER) begin
      upset.slot = 0;
      upset.bit_index = draw(register_width(upset.target));
    end else begin
      do upset.slot = draw(ITEMS_PER_SCRUB_SEGMENT); while (stored_bits(item_of(upset)) == 0);
      upset.bit_index = draw(stored_bits(item_of(upset)));
    end
    random_flips++;
    return upset;
  endfunction

  function automatic void flip(input upset_t upset);
    register_value_t register_value;
    segment_value_t  segment_value;
    logic            landed;

    upset.cycle = cycle_i;
    if (upset.kind == UPSET_REGISTER) begin
      register_value = register_copy(upset.target, upset.copy);
      set_register_copy(upset.target, upset.copy,
                        register_value ^ (register_value_t'(1) << upset.bit_index));
      landed = register_copy(upset.target, upset.copy) != register_value;
      register_flips++;
      register_hits[upset.target]++;
    end else begin
      segment_value = segment_copy(upset.target, upset.copy);
      segment_value[upset.slot] ^= stored_item_t'(1) << upset.bit_index;
      set_segment_copy(upset.target, upset.copy, segment_value);
      landed = segment_copy(upset.target, upset.copy) == segment_value;
      item_flips++;
      segment_hits[upset.target]++;
    end

    if (log_file != 0) $fwrite(log_file, "%0d %s\n", cycle_i, describe(upset));
    if (!landed) fail($sformatf("flip of %s did not land", describe(upset)));
    outstanding.push_back(upset);
  endfunction

  // Every flip must be voted out again within the limit
  function automatic void check_corrections();
    upset_t still[$];
    string message;

    foreach (outstanding[i]) begin
      int unsigned age = cycle_i - outstanding[i].cycle;

      if (age == 0) begin
        still.push_back(outstanding[i]);
      end else if (corrected(outstanding[i])) begin
        if (age > repair_limit(outstanding[i])) begin
          fail($sformatf(
               "%s flipped in cycle %0d was repaired after %0d cycles, not within %0d",
               describe(
                   outstanding[i]
               ),
               outstanding[i].cycle,
               age,
               repair_limit(
                   outstanding[i]
               )
               ));
        end
        if (outstanding[i].kind == UPSET_REGISTER) begin
          if (age > worst_register[outstanding[i].target]) begin
            worst_register[outstanding[i].target] = age;
          end
        end else if (age > worst_item) begin
          worst_item = age;
        end
      end else if (age >= CORRECTION_LIMIT) begin
        message =
            $sformatf("%s flipped in cycle %0d", describe(outstanding[i]), outstanding[i].cycle);
        fail($sformatf("%s still differs from its vote after %0d cycles", message, age));
      end else begin
        still.push_back(outstanding[i]);
      end
    end
    outstanding = still;
  endfunction

  function automatic int unsigned field(input string text);
    if (text.len() == 0) $fatal(1, "classifier upset injector: empty field");
    for (int i = 0; i < text.len(); i++) begin
      if (!(text.getc(i) inside {["0" : "9"]})) begin
        $fatal(1, "classifier upset injector: bad number %s", text);
      end
    end
    return text.atoi();
  endfunction

  // Scheduled flip: register <name> <copy> <bit> or item <bank> <item> <copy> <bit>
  function automatic void request(input int cycle, input string words[$]);
    upset_t upset;

    if (words.size() == 4 && words[0] == "register") begin
      upset.kind   = UPSET_REGISTER;
      upset.target = REGISTERS;
      for (int r = 0; r < REGISTERS; r++) begin
        if (register_name(r) == words[1]) upset.target = r;
      end
      if (upset.target == REGISTERS) begin
        $fatal(1, "classifier upset injector: no protected register %s", words[1]);
      end
      upset.slot = 0;
      upset.copy = field(words[2]);
      upset.bit_index = field(words[3]);
      if (upset.bit_index >= register_width(upset.target)) begin
        $fatal(1, "classifier upset injector: %s has no bit %0d", words[1], upset.bit_index);
      end
    end else if (words.size() == 5 && words[0] == "item") begin
      int unsigned bank = field(words[1]);
      int unsigned item = field(words[2]);

      upset.kind   = UPSET_ITEM;
      upset.target = SEGMENT_GROUPS;
      for (int s = 0; s < SEGMENT_GROUPS; s++) begin
        int unsigned first = segment_first_item(s);

        if (segment_bank(
                s
            ) == bank && item >= first && item < first + ITEMS_PER_SCRUB_SEGMENT) begin
          upset.target = s;
        end
      end
      if (upset.target == SEGMENT_GROUPS) begin
        $fatal(1, "classifier upset injector: no item %0d in bank %0d", item, bank);
      end
      upset.slot = item - segment_first_item(upset.target);
      upset.copy = field(words[3]);
      upset.bit_index = field(words[4]);
      if (upset.bit_index >= stored_bits(item)) begin
        $fatal(1, "classifier upset injector: item %0d has no bit %0d", item, upset.bit_index);
      end
    end else begin
      $fatal(1, "classifier upset injector: bad request %p", words);
    end

    if (upset.copy >= COPIES) $fatal(1, "classifier upset injector: no copy %0d", upset.copy);
    if (request_cycles.size() != 0 && cycle < request_cycles[$]) begin
      $fatal(1, "classifier upset injector: request for cycle %0d after one for %0d", cycle,
             request_cycles[$]);
    end
    requests.push_back(upset);
    request_cycles.push_back(cycle);
  endfunction

  // One request a line, <cycle> then the flip, in cycle order
  function automatic void read_requests(input string path);
    int    file;
    int    start;
    string line;
    string words[$];

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "classifier upset injector: cannot open %s", path);
    while ($fgets(
        line, file
    ) != 0) begin
      words = {};
      start = -1;
      for (int i = 0; i <= line.len(); i++) begin
        byte  character = (i < line.len()) ? line.getc(i) : 8'd32;
        logic blank = character inside {8'd9, 8'd10, 8'd13, 8'd32} || character == "#";

        if (blank && start >= 0) begin
          words.push_back(line.substr(start, i - 1));
          start = -1;
        end else if (!blank && start < 0) begin
          start = i;
        end
        if (character == "#") break;
      end
      if (words.size() == 0) continue;
      request(int'(field(words[0])), words[1:$]);
    end
    $fclose(file);
  endfunction

  function automatic int unsigned report();
    int unsigned registers_missed = 0;
    int unsigned segments_missed = 0;

    if (period != 0) begin
      for (int r = 0; r < REGISTERS; r++) begin
        if (register_hits[r] == 0) begin
          registers_missed++;
          $display("classifier upset injector: %s never flipped", register_name(r));
        end
      end
      for (int s = 0; s < SEGMENT_GROUPS; s++) begin
        if (segment_bits(s) != 0 && segment_hits[s] == 0) segments_missed++;
      end
      if (registers_missed + segments_missed != 0) begin
        fail($sformatf(
             "+classifier_upset_period=%0d given, but %0d registers and %0d segments were never flipped",
             period,
             registers_missed,
             segments_missed
             ));
      end
    end
    if (outstanding.size() != 0) begin
      fail($sformatf("%0d flips made too late to see their correction", outstanding.size()));
    end
    if (log_file != 0) $fclose(log_file);

    for (int r = 0; r < REGISTERS; r++) begin
      $display("classifier upset injector: %-40s %4d flips, worst correction %0d cycles",
               register_name(r), register_hits[r], worst_register[r]);
    end
    $display("classifier upset injector: %0d flips (%0d register, %0d item), %0d failures",
             register_flips + item_flips, register_flips, item_flips, failures);
    $display("classifier upset injector: worst item correction %0d cycles", worst_item);
    return failures;
  endfunction

  // Options and the size of the target list
  initial begin
    longint unsigned seed;
    string           path;
    int unsigned     register_bits;
    int unsigned     item_bits;

    seed = DEFAULT_SEED;
    void'($value$plusargs("classifier_upset_period=%d", period));
    void'($value$plusargs("classifier_upset_seed=%d", seed));
    random_state = (seed == 0) ? DEFAULT_SEED : seed;
    if ($value$plusargs("classifier_upset_requests=%s", path)) read_requests(path);
    if ($value$plusargs("classifier_upset_log=%s", path)) begin
      log_file = $fopen(path, "w");
      if (log_file == 0) $fatal(1, "classifier upset injector: cannot open %s", path);
      $fwrite(log_file,
              "# cycle register <name> <copy> <bit> | cycle item <bank> <item> <copy> <bit>\n");
    end

    register_bits = 0;
    item_bits = 0;
    for (int r = 0; r < REGISTERS; r++) begin
      register_bits += register_width(r);
      register_hits[r]  = 0;
      worst_register[r] = 0;
    end
    for (int s = 0; s < SEGMENT_GROUPS; s++) begin
      item_bits += segment_bits(s);
      segment_hits[s] = 0;
    end
    $display(
        "classifier upset injector: %0d register copies (%0d bits), %0d segment copies (%0d bits)",
        COPIES * REGISTERS, COPIES * register_bits, COPIES * SEGMENT_GROUPS, COPIES * item_bits);
  end

  // Flips go in mid-cycle, 1 ps after the falling edge, so that every
  // request for this cycle is in and the voters see the flip before the edge.
  always @(negedge clk_i) begin
    #1ps;
    check_corrections();

    while (request_cycles.size() != 0 && request_cycles[0] <= cycle_i) begin
      if (request_cycles.pop_front() < cycle_i) fail("a requested flip was not made in its cycle");
      flip(requests.pop_front());
    end

    // Random flips, each one shifted by up to seven cycles so that they fall
    // on every word of a frame
    ready_cycles = rst_ni ? ready_cycles + 1 : 0;
    if (period != 0 && due < 0) due = int'(period) + int'(draw(SPREAD_CYCLES));
    if (period != 0 && cycle_i >= due && ready_cycles > SETTLE_CYCLES &&
        cycle_i < cycles_i - int'(CORRECTION_LIMIT)) begin
      flip(random_upset());
      base += int'(period);
      due = base + int'(period) + int'(draw(SPREAD_CYCLES));
    end
  end

endmodule
