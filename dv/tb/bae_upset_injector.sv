// Upset injection into the protected copies of the design
module bae_upset_injector
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input int   cycle_i,
    input int   cycles_i
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned CORRECTION_LIMIT = 64;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam longint unsigned DEFAULT_SEED = 64'd1;

  `include "bae_upset_targets.svh"

  typedef enum logic {
    UPSET_REGISTER,
    UPSET_WEIGHT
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

  upset_t          outstanding        [$];
  upset_t          requests           [$];
  int unsigned     period = 0;
  longint unsigned random_state;
  int              log_file = 0;
  int              due = -1;
  int              base = 0;
  int unsigned     ready_cycles = 0;
  int unsigned     register_flips = 0;
  int unsigned     weight_flips = 0;
  int unsigned     worst_register = 0;
  int unsigned     worst_weight = 0;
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
    $display("%%Error: upset injector, cycle %0d: %s", cycle_i, message);
  endfunction

  function automatic int unsigned stored_bits(input int unsigned item);
    if (item >= ITEMS) return 0;
    return $countones(item_mask(bae_item_addr_t'(item), 8'hFF));
  endfunction

  function automatic int unsigned item_of(input upset_t upset);
    return segment_first_item(upset.target) + upset.slot;
  endfunction

  // Copy value and its vote
  function automatic logic corrected(input upset_t upset);
    register_value_t registers[COPIES];
    segment_value_t  segments [COPIES];
    bae_item_t       items    [COPIES];

    if (upset.kind == UPSET_REGISTER) begin
      for (int c = 0; c < COPIES; c++) registers[c] = register_copy(upset.target, c);
      return registers[upset.copy] == ((registers[0] & registers[1]) | (registers[1] & registers[2])
                                       | (registers[2] & registers[0]));
    end
    for (int c = 0; c < COPIES; c++) begin
      segments[c] = segment_copy(upset.target, c);
      items[c] = segments[c][upset.slot];
    end
    return items[upset.copy] == ((items[0] & items[1]) | (items[1] & items[2]) | (items[2] & items[0]));
  endfunction

  function automatic logic busy(input upset_kind_e kind, input int unsigned target);
    foreach (outstanding[i]) begin
      if (outstanding[i].kind == kind && outstanding[i].target == target) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string describe(input upset_t upset);
    int unsigned bank;
    int unsigned item;

    if (upset.kind == UPSET_REGISTER) begin
      return $sformatf("register %s %0d %0d", register_name(upset.target), upset.copy,
                       upset.bit_index);
    end
    bank = segment_bank(upset.target);
    item = item_of(upset);
    return $sformatf("weight %0d %0d %0d %0d", bank, item, upset.copy, upset.bit_index);
  endfunction

  // Half the flips go to registers, because weight bits outnumber register
  // bits many times over and would otherwise take nearly every flip.
  function automatic upset_t random_upset();
    upset_t upset;
    logic   usable;

    do begin
      upset.kind = (draw(2) == 0) ? UPSET_REGISTER : UPSET_WEIGHT;
      if (upset.kind == UPSET_REGISTER) begin
        upset.target = draw(REGISTERS);
        upset.slot = 0;
        upset.bit_index = draw(register_width(upset.target));
      end else begin
        upset.target = draw(SEGMENT_GROUPS);
        upset.slot = draw(ITEMS_PER_SEGMENT);
        upset.bit_index = 0;
        if (stored_bits(item_of(upset)) != 0) upset.bit_index = draw(stored_bits(item_of(upset)));
      end
      upset.copy = draw(COPIES);
      usable = !busy(upset.kind, upset.target);
      if (upset.kind == UPSET_WEIGHT && stored_bits(item_of(upset)) == 0) usable = 1'b0;
    end while (!usable);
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
    end else begin
      segment_value = segment_copy(upset.target, upset.copy);
      segment_value[upset.slot] ^= bae_item_t'(1) << upset.bit_index;
      set_segment_copy(upset.target, upset.copy, segment_value);
      landed = segment_copy(upset.target, upset.copy) == segment_value;
      weight_flips++;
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
        if (outstanding[i].kind == UPSET_REGISTER && age > worst_register) worst_register = age;
        if (outstanding[i].kind == UPSET_WEIGHT && age > worst_weight) worst_weight = age;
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
    if (text.len() == 0) $fatal(1, "upset injector: empty field");
    for (int i = 0; i < text.len(); i++) begin
      if (!(text.getc(i) inside {["0" : "9"]})) $fatal(1, "upset injector: bad number %s", text);
    end
    return text.atoi();
  endfunction

  // Scheduled flip from the scenario: register <name> <copy> <bit> or
  // weight <bank> <item> <copy> <bit>, applied in the current cycle
  function automatic void request(input string words[$]);
    upset_t upset;
    int     count = words.size();

    if (count == 5 && words[1] == "register") begin
      upset.kind   = UPSET_REGISTER;
      upset.target = REGISTERS;
      for (int r = 0; r < REGISTERS; r++) begin
        if (register_name(r) == words[2]) upset.target = r;
      end
      if (upset.target == REGISTERS)
        $fatal(1, "upset injector: no protected register %s", words[2]);
      upset.slot = 0;
      upset.copy = field(words[3]);
      upset.bit_index = field(words[4]);
      if (upset.bit_index >= register_width(upset.target)) begin
        $fatal(1, "upset injector: %s has no bit %0d", words[2], upset.bit_index);
      end
    end else if (count == 6 && words[1] == "weight") begin
      int unsigned bank = field(words[2]);
      int unsigned item = field(words[3]);

      upset.kind   = UPSET_WEIGHT;
      upset.target = SEGMENT_GROUPS;
      for (int s = 0; s < SEGMENT_GROUPS; s++) begin
        int unsigned first = segment_first_item(s);

        if (segment_bank(s) == bank && item >= first && item < first + ITEMS_PER_SEGMENT) begin
          upset.target = s;
        end
      end
      if (upset.target == SEGMENT_GROUPS) begin
        $fatal(1, "upset injector: no item %0d in bank %0d", item, bank);
      end
      upset.slot = item - segment_first_item(upset.target);
      upset.copy = field(words[4]);
      upset.bit_index = field(words[5]);
      if (upset.bit_index >= stored_bits(item)) begin
        $fatal(1, "upset injector: item %0d has no bit %0d", item, upset.bit_index);
      end
    end else begin
      $fatal(1, "upset injector: bad request %p", words);
    end

    if (upset.copy >= COPIES) $fatal(1, "upset injector: no copy %0d", upset.copy);
    requests.push_back(upset);
  endfunction

  function automatic int unsigned report();
    if (period != 0 && register_flips + weight_flips == 0) begin
      fail($sformatf("+upset_period=%0d given, but the run was too short for a flip", period));
    end
    if (outstanding.size() != 0) begin
      fail($sformatf("%0d flips made too late to see their correction", outstanding.size()));
    end
    if (log_file != 0) $fclose(log_file);
    $display("upset injector: %0d flips (%0d register, %0d weight), %0d failures",
             register_flips + weight_flips, register_flips, weight_flips, failures);
    $display("upset injector: worst correction %0d cycles (register %0d, weight %0d)",
             (worst_register > worst_weight) ? worst_register : worst_weight, worst_register,
             worst_weight);
    return failures;
  endfunction

  // Options and the size of the target list
  initial begin
    longint unsigned seed;
    string           path;
    int unsigned     register_bits;
    int unsigned     items;
    int unsigned     item_bits;

    seed = DEFAULT_SEED;
    void'($value$plusargs("upset_period=%d", period));
    void'($value$plusargs("upset_seed=%d", seed));
    random_state = (seed == 0) ? DEFAULT_SEED : seed;
    if ($value$plusargs("upset_log=%s", path)) begin
      log_file = $fopen(path, "w");
      if (log_file == 0) $fatal(1, "upset injector: cannot open %s", path);
      $fwrite(log_file,
              "# cycle register <name> <copy> <bit> | cycle weight <bank> <item> <copy> <bit>\n");
    end

    register_bits = 0;
    items = 0;
    item_bits = 0;
    for (int r = 0; r < REGISTERS; r++) register_bits += register_width(r);
    for (int s = 0; s < SEGMENT_GROUPS; s++) begin
      for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
        items += (stored_bits(segment_first_item(s) + i) != 0) ? 1 : 0;
        item_bits += stored_bits(segment_first_item(s) + i);
      end
    end
    $display("upset injector: %0d register copies (%0d bits) and %0d weight item copies (%0d bits)",
             COPIES * REGISTERS, COPIES * register_bits, COPIES * items, COPIES * item_bits);
  end

  // Flips go in mid-cycle, 1 ps after the falling edge, so that the
  // scenario's requests for this cycle, queued at that edge, are all in.
  always @(negedge clk_i) begin
    #1ps;
    check_corrections();

    while (requests.size() != 0) flip(requests.pop_front());

    // Random flips, each one shifted by up to seven cycles so that they fall
    // on every phase of the frame
    ready_cycles = (rst_ni && dut.cfg_rst_n && dut.core_rst_n) ? ready_cycles + 1 : 0;
    if (period != 0 && due < 0) due = int'(period) + int'(draw(WORDS_PER_FRAME));
    if (period != 0 && cycle_i >= due && ready_cycles > SETTLE_CYCLES &&
        cycle_i < cycles_i - int'(CORRECTION_LIMIT)) begin
      flip(random_upset());
      base += int'(period);
      due = base + int'(period) + int'(draw(WORDS_PER_FRAME));
    end
  end

endmodule
