// Upset injection into the protected copies of either block
package bae_upset_pkg;

  localparam int unsigned COPIES = 3;
  localparam int unsigned CORRECTION_LIMIT = 64;
  localparam int unsigned REGISTER_BITS_MAX = 256;
  localparam int unsigned ITEM_BITS_MAX = 8;
  localparam longint unsigned DEFAULT_SEED = 64'd1;

  typedef logic [REGISTER_BITS_MAX-1:0] upset_register_t;
  typedef logic [ITEM_BITS_MAX-1:0] upset_item_t;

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

  typedef upset_t upset_queue_t[$];

  // Copies of one design, as its generated target list reaches them. The
  // flips themselves are written by the block's module, because Verilator
  // does not take a blocking write from a class method into a flop that the
  // design assigns with a nonblocking one.
  virtual class upset_targets;
    pure virtual function int unsigned registers();
    pure virtual function string register_label(input int unsigned register);
    pure virtual function int unsigned register_bits(input int unsigned register);
    pure virtual function upset_register_t read_register(input int unsigned register,
                                                         input int unsigned copy);
    pure virtual function int unsigned segments();
    pure virtual function int unsigned slots();
    pure virtual function int unsigned bank_of(input int unsigned segment);
    pure virtual function int unsigned first_item_of(input int unsigned segment);
    pure virtual function upset_item_t stored_mask(input int unsigned segment,
                                                   input int unsigned slot);
    pure virtual function upset_item_t read_item(input int unsigned segment,
                                                 input int unsigned slot, input int unsigned copy);
  endclass

  // Picks flips of one copy at a time, random or requested, and checks that
  // every flipped copy agrees with its vote again within the bound of its
  // kind. A block's module sets the options below before start(), and in
  // every cycle makes the flips that step() returns and passes each to
  // made().
  class upset_injector;
    upset_targets targets;

    // Options
    string name;
    string plusarg;
    string item_word = "item";
    int unsigned settle_cycles = 4;
    int unsigned spread_cycles = 8;
    bit every_group = 1'b0;
    int unsigned register_limit = CORRECTION_LIMIT;
    int unsigned item_limit = CORRECTION_LIMIT;
    string synchronizer = "";
    int unsigned synchronizer_limit = CORRECTION_LIMIT;

    upset_t outstanding[$];
    upset_t requests[$];
    int request_cycles[$];
    int unsigned register_order[$];
    int unsigned segment_order[$];
    int unsigned register_hits[];
    int unsigned segment_hits[];
    int unsigned worst_register[];
    int unsigned period = 0;
    longint unsigned random_state = DEFAULT_SEED;
    int log_file = 0;
    int due = -1;
    int base = 0;
    int cycle = 0;
    int unsigned ready_cycles = 0;
    int unsigned random_flips = 0;
    int unsigned register_flips = 0;
    int unsigned item_flips = 0;
    int unsigned worst_item = 0;
    int unsigned failures = 0;

    function new(upset_targets targets, string name, string plusarg);
      this.targets = targets;
      this.name = name;
      this.plusarg = plusarg;
    endfunction

    // Seeded generator (xorshift64*), so a run is repeatable whatever the simulator seed
    function int unsigned draw(input int unsigned range);
      random_state ^= random_state >> 12;
      random_state ^= random_state << 25;
      random_state ^= random_state >> 27;
      return int'(((random_state * 64'h2545_F491_4F6C_DD1D) >> 32) % 64'(range));
    endfunction

    function void fail(input string message);
      failures++;
      $display("%%Error: %s, cycle %0d: %s", name, cycle, message);
    endfunction

    function int unsigned stored_bits(input int unsigned segment, input int unsigned slot);
      return $countones(targets.stored_mask(segment, slot));
    endfunction

    // Position of the n-th bit that an item stores
    function int unsigned stored_bit(input int unsigned segment, input int unsigned slot,
                                     input int unsigned n);
      upset_item_t mask = targets.stored_mask(segment, slot);
      int unsigned seen = 0;

      for (int b = 0; b < ITEM_BITS_MAX; b++) begin
        if (mask[b]) begin
          if (seen == n) return b;
          seen++;
        end
      end
      return ITEM_BITS_MAX;
    endfunction

    function int unsigned segment_bits(input int unsigned segment);
      int unsigned bits = 0;

      for (int s = 0; s < targets.slots(); s++) bits += stored_bits(segment, s);
      return bits;
    endfunction

    // Copy value and its vote
    function logic corrected(input upset_t upset);
      upset_register_t registers[COPIES];
      upset_item_t     items    [COPIES];

      if (upset.kind == UPSET_REGISTER) begin
        for (int c = 0; c < COPIES; c++) registers[c] = targets.read_register(upset.target, c);
        return registers[upset.copy] == ((registers[0] & registers[1]) |
                                         (registers[1] & registers[2]) |
                                         (registers[2] & registers[0]));
      end
      for (int c = 0; c < COPIES; c++) items[c] = targets.read_item(upset.target, upset.slot, c);
      return items[upset.copy] == ((items[0] & items[1]) | (items[1] & items[2]) |
                                   (items[2] & items[0]));
    endfunction

    function int unsigned repair_limit(input upset_t upset);
      string label;

      if (upset.kind == UPSET_ITEM) return item_limit;
      label = targets.register_label(upset.target);
      if (synchronizer.len() != 0 && label.len() >= synchronizer.len() && label.substr(
              0, synchronizer.len() - 1
          ) == synchronizer) begin
        return synchronizer_limit;
      end
      return register_limit;
    endfunction

    function logic busy(input upset_kind_e kind, input int unsigned target);
      foreach (outstanding[i]) begin
        if (outstanding[i].kind == kind && outstanding[i].target == target) return 1'b1;
      end
      return 1'b0;
    endfunction

    function string describe(input upset_t upset);
      if (upset.kind == UPSET_REGISTER) begin
        return $sformatf("register %s %0d %0d", targets.register_label(upset.target), upset.copy,
                         upset.bit_index);
      end
      return $sformatf(
          "%s %0d %0d %0d %0d",
          item_word,
          targets.bank_of(
              upset.target
          ),
          targets.first_item_of(
              upset.target
          ) + upset.slot,
          upset.copy,
          upset.bit_index
      );
    endfunction

    // With every_group, targets are taken from shuffled lists of every
    // register and every segment that stores bits, so that a run of a few
    // hundred flips reaches every protected group, and registers and
    // segments take turns. Otherwise half the flips go to registers, drawn
    // at random. Item bits outnumber register bits many times over in both.
    function void shuffle(ref int unsigned order[$]);
      for (int i = order.size() - 1; i > 0; i--) begin
        int unsigned j = draw(i + 1);
        int unsigned swap = order[i];

        order[i] = order[j];
        order[j] = swap;
      end
    endfunction

    function int unsigned next_target(input upset_kind_e kind);
      if (kind == UPSET_REGISTER) begin
        if (register_order.size() == 0) begin
          for (int r = 0; r < targets.registers(); r++) register_order.push_back(r);
          shuffle(register_order);
        end
        return register_order.pop_front();
      end
      if (segment_order.size() == 0) begin
        for (int s = 0; s < targets.segments(); s++) begin
          if (segment_bits(s) != 0) segment_order.push_back(s);
        end
        shuffle(segment_order);
      end
      return segment_order.pop_front();
    endfunction

    function upset_t group_upset();
      upset_t upset;

      upset.kind = (random_flips % 2 == 0) ? UPSET_REGISTER : UPSET_ITEM;
      do upset.target = next_target(upset.kind); while (busy(upset.kind, upset.target));
      upset.copy = draw(COPIES);
      if (upset.kind == UPSET_REGISTER) begin
        upset.slot = 0;
        upset.bit_index = draw(targets.register_bits(upset.target));
      end else begin
        do upset.slot = draw(targets.slots()); while (stored_bits(upset.target, upset.slot) == 0);
        upset.bit_index =
            stored_bit(upset.target, upset.slot, draw(stored_bits(upset.target, upset.slot)));
      end
      return upset;
    endfunction

    function upset_t uniform_upset();
      upset_t upset;
      logic   usable;

      do begin
        upset.kind = (draw(2) == 0) ? UPSET_REGISTER : UPSET_ITEM;
        if (upset.kind == UPSET_REGISTER) begin
          upset.target = draw(targets.registers());
          upset.slot = 0;
          upset.bit_index = draw(targets.register_bits(upset.target));
        end else begin
          upset.target = draw(targets.segments());
          upset.slot = draw(targets.slots());
          upset.bit_index = 0;
          if (stored_bits(upset.target, upset.slot) != 0) begin
            upset.bit_index =
                stored_bit(upset.target, upset.slot, draw(stored_bits(upset.target, upset.slot)));
          end
        end
        upset.copy = draw(COPIES);
        usable = !busy(upset.kind, upset.target);
        if (upset.kind == UPSET_ITEM && stored_bits(upset.target, upset.slot) == 0) usable = 1'b0;
      end while (!usable);
      return upset;
    endfunction

    // A flip made by the module, landed if the copy changed as asked
    function void made(input upset_t upset, input logic landed);
      if (upset.kind == UPSET_REGISTER) begin
        register_flips++;
        register_hits[upset.target]++;
      end else begin
        item_flips++;
        segment_hits[upset.target]++;
      end
      if (log_file != 0) $fwrite(log_file, "%0d %s\n", cycle, describe(upset));
      if (!landed) fail($sformatf("flip of %s did not land", describe(upset)));
    endfunction

    // Every flip must be voted out again within the bound of its kind
    function void check_corrections();
      upset_t still[$];
      int unsigned age;

      foreach (outstanding[i]) begin
        age = cycle - outstanding[i].cycle;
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
          if (outstanding[i].kind == UPSET_ITEM && age > worst_item) worst_item = age;
          if (outstanding[i].kind == UPSET_REGISTER && age > worst_register[outstanding[i].target])
            worst_register[outstanding[i].target] = age;
        end else if (age >= CORRECTION_LIMIT) begin
          fail($sformatf(
               "%s flipped in cycle %0d still differs from its vote after %0d cycles",
               describe(
                   outstanding[i]
               ),
               outstanding[i].cycle,
               age
               ));
        end else begin
          still.push_back(outstanding[i]);
        end
      end
      outstanding = still;
    endfunction

    function int unsigned field(input string text);
      if (text.len() == 0) $fatal(1, "%s: empty field", name);
      for (int i = 0; i < text.len(); i++) begin
        if (!(text.getc(i) inside {["0" : "9"]})) $fatal(1, "%s: bad number %s", name, text);
      end
      return text.atoi();
    endfunction

    // Requested flip for a cycle: register <name> <copy> <bit> or
    // <item word> <bank> <item> <copy> <bit>
    function void request(input int at, input string words[$]);
      upset_t upset;

      if (words.size() == 4 && words[0] == "register") begin
        upset.kind   = UPSET_REGISTER;
        upset.target = targets.registers();
        for (int r = 0; r < targets.registers(); r++) begin
          if (targets.register_label(r) == words[1]) upset.target = r;
        end
        if (upset.target == targets.registers())
          $fatal(1, "%s: no protected register %s", name, words[1]);
        upset.slot = 0;
        upset.copy = field(words[2]);
        upset.bit_index = field(words[3]);
        if (upset.bit_index >= targets.register_bits(upset.target))
          $fatal(1, "%s: %s has no bit %0d", name, words[1], upset.bit_index);
      end else if (words.size() == 5 && words[0] == item_word) begin
        int unsigned bank = field(words[1]);
        int unsigned item = field(words[2]);
        upset_item_t mask;

        upset.kind   = UPSET_ITEM;
        upset.target = targets.segments();
        for (int s = 0; s < targets.segments(); s++) begin
          int unsigned first = targets.first_item_of(s);

          if (targets.bank_of(s) == bank && item >= first && item < first + targets.slots())
            upset.target = s;
        end
        if (upset.target == targets.segments())
          $fatal(1, "%s: no item %0d in bank %0d", name, item, bank);
        upset.slot = item - targets.first_item_of(upset.target);
        upset.copy = field(words[3]);
        upset.bit_index = field(words[4]);
        mask = targets.stored_mask(upset.target, upset.slot);
        if (upset.bit_index >= ITEM_BITS_MAX || !mask[upset.bit_index])
          $fatal(1, "%s: item %0d has no bit %0d", name, item, upset.bit_index);
      end else begin
        $fatal(1, "%s: bad request %p", name, words);
      end

      if (upset.copy >= COPIES) $fatal(1, "%s: no copy %0d", name, upset.copy);
      if (request_cycles.size() != 0 && at < request_cycles[$]) begin
        $fatal(1, "%s: request for cycle %0d after one for %0d", name, at, request_cycles[$]);
      end
      requests.push_back(upset);
      request_cycles.push_back(at);
    endfunction

    // One request a line, <cycle> then the flip, in cycle order
    function void read_requests(input string path);
      int    file;
      int    start;
      string line;
      string words[$];

      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "%s: cannot open %s", name, path);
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

    // Options from the plusargs, and the size of the target list
    function void start();
      longint unsigned seed = DEFAULT_SEED;
      string           path;
      int unsigned     register_bits = 0;
      int unsigned     items = 0;
      int unsigned     item_bits = 0;

      void'($value$plusargs({plusarg, "_period=%d"}, period));
      void'($value$plusargs({plusarg, "_seed=%d"}, seed));
      random_state = (seed == 0) ? DEFAULT_SEED : seed;
      if ($value$plusargs({plusarg, "_requests=%s"}, path)) read_requests(path);
      if ($value$plusargs({plusarg, "_log=%s"}, path)) begin
        log_file = $fopen(path, "w");
        if (log_file == 0) $fatal(1, "%s: cannot open %s", name, path);
        $fwrite(log_file,
                "# cycle register <name> <copy> <bit> | cycle %s <bank> <item> <copy> <bit>\n",
                item_word);
      end

      register_hits  = new[targets.registers()];
      worst_register = new[targets.registers()];
      segment_hits   = new[targets.segments()];
      for (int r = 0; r < targets.registers(); r++) begin
        register_bits += targets.register_bits(r);
        if (targets.register_bits(r) > REGISTER_BITS_MAX)
          $fatal(
              1, "%s: %s is wider than %0d bits", name, targets.register_label(r), REGISTER_BITS_MAX
          );
      end
      for (int s = 0; s < targets.segments(); s++) begin
        for (int i = 0; i < targets.slots(); i++) begin
          items += (stored_bits(s, i) != 0) ? 1 : 0;
          item_bits += stored_bits(s, i);
        end
      end
      $display("%s: %0d register copies (%0d bits) and %0d item copies (%0d bits)", name,
               COPIES * targets.registers(), COPIES * register_bits, COPIES * items,
               COPIES * item_bits);
    endfunction

    function void pick(input upset_t upset, ref upset_queue_t flips);
      upset.cycle = cycle;
      outstanding.push_back(upset);
      flips.push_back(upset);
    endfunction

    // Flips of one cycle, called 1 ps after the falling edge, so that every
    // request for this cycle is in and the voters see the flip before the
    // next edge. Random flips come every period cycles once the block has
    // been ready for settle_cycles, each shifted by up to spread_cycles - 1
    // so that they fall on every word of a frame, and none so late that its
    // correction is not seen.
    function upset_queue_t step(input int at, input int cycles, input logic ready);
      upset_queue_t flips;

      cycle = at;
      check_corrections();

      while (request_cycles.size() != 0 && request_cycles[0] <= cycle) begin
        if (request_cycles.pop_front() < cycle) fail("a requested flip was not made in its cycle");
        pick(requests.pop_front(), flips);
      end

      ready_cycles = ready ? ready_cycles + 1 : 0;
      if (period != 0 && due < 0) due = int'(period) + int'(draw(spread_cycles));
      if (period != 0 && cycle >= due && ready_cycles > settle_cycles &&
          cycle < cycles - int'(CORRECTION_LIMIT)) begin
        pick(every_group ? group_upset() : uniform_upset(), flips);
        random_flips++;
        base += int'(period);
        due = base + int'(period) + int'(draw(spread_cycles));
      end
      return flips;
    endfunction

    function int unsigned report();
      int unsigned registers_missed = 0;
      int unsigned segments_missed = 0;
      int unsigned worst = 0;

      if (period != 0 && random_flips == 0) begin
        fail($sformatf("+%s_period=%0d given, but the run was too short for a flip", plusarg, period
             ));
      end
      if (period != 0 && every_group) begin
        for (int r = 0; r < targets.registers(); r++) begin
          if (register_hits[r] == 0) begin
            registers_missed++;
            $display("%s: %s never flipped", name, targets.register_label(r));
          end
        end
        for (int s = 0; s < targets.segments(); s++) begin
          if (segment_bits(s) != 0 && segment_hits[s] == 0) segments_missed++;
        end
        if (registers_missed + segments_missed != 0) begin
          fail($sformatf(
               "+%s_period=%0d given, but %0d registers and %0d segments were never flipped",
               plusarg,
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

      for (int r = 0; r < targets.registers(); r++) begin
        if (every_group) begin
          $display("%s: %-40s %4d flips, worst correction %0d cycles", name,
                   targets.register_label(r), register_hits[r], worst_register[r]);
        end
        if (worst_register[r] > worst) worst = worst_register[r];
      end
      $display("%s: %0d flips (%0d register, %0d %s), %0d failures", name,
               register_flips + item_flips, register_flips, item_flips, item_word, failures);
      $display("%s: worst correction %0d cycles (register %0d, %s %0d)", name,
               (worst > worst_item) ? worst : worst_item, worst, item_word, worst_item);
      return failures;
    endfunction
  endclass

endpackage
