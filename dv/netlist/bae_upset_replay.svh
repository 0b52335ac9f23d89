// Ports, preloads and flips of an RTL run, replayed on the netlist. The bench
// includes the copy access first and defines BENCH, ITEM_WORD and the tasks
// read_fields(), drive(), write_trace_line(), repair_limit(), count_flip()
// and finish_run().

localparam real HALF_PERIOD = 7.8125;
localparam integer COPIES = 3;
localparam integer CORRECTION_LIMIT = 64;
localparam integer PRELOAD_CYCLE = 3;
localparam integer MAX_CYCLES = 1 << 17;
localparam integer MAX_FLIPS = 1 << 15;
localparam integer MAX_PRELOADS = 4096;

// Clock and cycle count
reg clk = 1'b0;
integer edges = 0;
integer first_release = 0;
integer cycle;

always #(HALF_PERIOD) clk = ~clk;

always @(*) cycle = edges - first_release;

// rst_ni and the cycles of the RTL run's trace
reg rst_n = 1'b1;
reg input_rst_n[0:MAX_CYCLES-1];
integer first_cycle;
integer last_cycle;
integer trace_file = 0;
reg upsets_given = 1'b0;

// Flips of the RTL run, in cycle order
integer flip_cycle[0:MAX_FLIPS-1];
reg flip_item[0:MAX_FLIPS-1];
integer flip_target[0:MAX_FLIPS-1];
integer flip_slot[0:MAX_FLIPS-1];
integer flip_copy[0:MAX_FLIPS-1];
integer flip_bit[0:MAX_FLIPS-1];
integer flip_count = 0;
integer next_flip = 0;

// Flips not yet voted out
integer outstanding[0:MAX_FLIPS-1];
integer outstanding_count = 0;

integer preload_bank[0:MAX_PRELOADS-1];
integer preload_item[0:MAX_PRELOADS-1];
integer preload_value[0:MAX_PRELOADS-1];
integer preload_count = 0;

integer failures = 0;
integer register_flips = 0;
integer item_flips = 0;
integer worst_register = 0;
integer worst_item = 0;
integer release_cycle = 0;
reg last_rst_n = 1'b1;

task automatic fail(input string message);
  failures = failures + 1;
  if (failures <= 20) $display("%%Error: %s, cycle %0d: %s", BENCH, cycle, message);
endtask

// Signed hexadecimal cycle, as the trace writes it
function automatic integer trace_cycle(input string text);
  string digits;
  integer value;
  if (text.len() > 1 && text[0] == 8'd45) begin
    digits = text.substr(1, text.len() - 1);
    value = digits.atohex();
    return -value;
  end
  value = text.atohex();
  return value;
endfunction

// The cycle and rst_ni of each line, and the bench's own fields with
// read_fields()
task automatic read_trace(input string path);
  integer file;
  integer at;
  string cycle_text;
  reg rst_value;

  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "cannot open %s", path);
  first_cycle = 0;
  last_cycle = 0;
  forever begin
    if ($fscanf(file, "%s %h", cycle_text, rst_value) != 2) break;
    at = trace_cycle(cycle_text);
    if (last_cycle == 0 && first_cycle == 0) first_cycle = at;
    else if (at != last_cycle + 1) $fatal(1, "%s: cycle %0d follows %0d", path, at, last_cycle);
    if (at - first_cycle >= MAX_CYCLES) $fatal(1, "%s: more than %0d cycles", path, MAX_CYCLES);
    last_cycle = at;
    input_rst_n[at-first_cycle] = rst_value;
    read_fields(file, at - first_cycle);
  end
  $fclose(file);
  if (first_cycle >= 0 || last_cycle <= 0) $fatal(1, "%s: no reset and release", path);
endtask

// Preloads from the scenario. Every other event reaches the netlist
// through the ports of the trace, except the backdoor's own flips.
task automatic read_scenario(input string path);
  integer file;
  integer bank;
  integer item;
  integer value;
  string line;
  string keyword;
  string kind;
  integer at;

  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "cannot open %s", path);
  while ($fgets(line, file) != 0) begin
    if ($sscanf(line, "%s", keyword) != 1) continue;
    if (keyword == "preload") begin
      if ($sscanf(line, "%s %d %d %h", keyword, bank, item, value) != 4)
        $fatal(1, "scenario: bad line %s", line);
      if (preload_count >= MAX_PRELOADS) $fatal(1, "scenario: more than %0d preloads", MAX_PRELOADS);
      preload_bank[preload_count] = bank;
      preload_item[preload_count] = item;
      preload_value[preload_count] = value;
      preload_count = preload_count + 1;
    end else if (keyword == "event") begin
      if ($sscanf(line, "%s %d %s", keyword, at, kind) == 3 && kind == "flip")
        $fatal(1, "scenario: backdoor flips are not replayed");
    end
  end
  $fclose(file);
endtask

function automatic reg starts_with(input string text, input string prefix);
  string head;
  if (text.len() < prefix.len()) return 1'b0;
  head = text.substr(0, prefix.len() - 1);
  return head == prefix;
endfunction

function automatic integer register_index(input string name);
  integer r;
  for (r = 0; r < REGISTERS; r = r + 1) if (register_name(r) == name) return r;
  return -1;
endfunction

function automatic integer segment_index(input integer bank, input integer item);
  integer s;
  for (s = 0; s < SEGMENT_GROUPS; s = s + 1) begin
    if (segment_bank(s) == bank && item >= segment_first_item(s) &&
        item < segment_first_item(s) + ITEMS_PER_SEGMENT) begin
      return s;
    end
  end
  return -1;
endfunction

// Upset log of the RTL run: cycle register <name> <copy> <bit> or cycle
// <item word> <bank> <item> <copy> <bit>
task automatic read_upsets(input string path);
  integer file;
  integer at;
  integer bank;
  integer item;
  integer copy;
  integer bit_index;
  segment_value_t mask;
  bae_item_t item_mask;
  string line;
  string kind;
  string name;

  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "cannot open %s", path);
  while ($fgets(line, file) != 0) begin
    if (line[0] == 8'd35 || $sscanf(line, "%d %s", at, kind) != 2) continue;
    if (flip_count >= MAX_FLIPS) $fatal(1, "%s: more than %0d flips", path, MAX_FLIPS);
    if (flip_count > 0 && at < flip_cycle[flip_count-1]) $fatal(1, "%s: flips out of order", path);
    flip_cycle[flip_count] = at;
    if (kind == "register" && $sscanf(line, "%d %s %s %d %d", at, kind, name, copy, bit_index) == 5) begin
      flip_item[flip_count] = 1'b0;
      flip_target[flip_count] = register_index(name);
      flip_slot[flip_count] = 0;
      if (flip_target[flip_count] < 0) $fatal(1, "no register %s in the netlist", name);
      if (bit_index >= register_width(flip_target[flip_count])) $fatal(1, "%s has no bit %0d", name, bit_index);
    end else if (kind == ITEM_WORD &&
                 $sscanf(line, "%d %s %d %d %d %d", at, kind, bank, item, copy, bit_index) == 6) begin
      flip_item[flip_count] = 1'b1;
      flip_target[flip_count] = segment_index(bank, item);
      if (flip_target[flip_count] < 0) $fatal(1, "no item %0d of bank %0d in the netlist", item, bank);
      flip_slot[flip_count] = item - segment_first_item(flip_target[flip_count]);
      mask = segment_mask(flip_target[flip_count]);
      item_mask = mask[flip_slot[flip_count]];
      if (bit_index >= $bits(bae_item_t) || !item_mask[bit_index])
        $fatal(1, "item %0d of bank %0d has no bit %0d", item, bank, bit_index);
    end else begin
      $fatal(1, "%s: bad line %s", path, line);
    end
    if (copy < 0 || copy >= COPIES) $fatal(1, "%s: no copy %0d", path, copy);
    flip_copy[flip_count] = copy;
    flip_bit[flip_count] = bit_index;
    flip_count = flip_count + 1;
  end
  $fclose(file);
endtask

initial begin
  string trace_path;
  string scenario_path;
  string upsets_path;
  string output_path;

  if (!$value$plusargs("rtl_trace=%s", trace_path)) $fatal(1, "no +rtl_trace=PATH");
  if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=PATH");
  if (!$value$plusargs("trace=%s", output_path)) $fatal(1, "no +trace=PATH");
  read_trace(trace_path);
  read_scenario(scenario_path);
  if ($value$plusargs("upsets=%s", upsets_path)) begin
    upsets_given = 1'b1;
    read_upsets(upsets_path);
  end
  trace_file = $fopen(output_path, "w");
  if (trace_file == 0) $fatal(1, "cannot open %s", output_path);
  $display("%s: cycles %0d to %0d, %0d preloads, %0d flips", BENCH, first_cycle, last_cycle, preload_count,
           flip_count);

  // The RTL bench traces from its second edge on
  first_release = 1 - first_cycle;
  drive(0);
end

// Inputs of the next cycle, from the edge that starts it
always @(posedge clk) begin
  edges <= edges + 1;
  if (edges + 1 - first_release <= last_cycle) drive(edges + 1 - first_release - first_cycle);
end

// Trace line in mid-cycle, then the preloads and flips 1 ps later, as the
// RTL bench makes them
always @(negedge clk) begin
  if (edges > 0) begin
    write_trace_line();
    if (rst_n && !last_rst_n) release_cycle = cycle;
    last_rst_n = rst_n;
    #0.001;
    if (rst_n && cycle == release_cycle + PRELOAD_CYCLE) preload_all();
    check_corrections();
    while (next_flip < flip_count && flip_cycle[next_flip] == cycle) begin
      flip(next_flip);
      next_flip = next_flip + 1;
    end
    if (next_flip < flip_count && flip_cycle[next_flip] < cycle) begin
      $fatal(1, "flip of cycle %0d missed", flip_cycle[next_flip]);
    end
    if (cycle == last_cycle) finish_run();
  end
end

// A copy has flops only for the bits its items store, so the others are
// dropped
task automatic preload_all();
  integer index;
  integer segment;
  integer copy;
  segment_value_t value;
  for (index = 0; index < preload_count; index = index + 1) begin
    segment = segment_index(preload_bank[index], preload_item[index]);
    if (segment < 0) $fatal(1, "no item %0d of bank %0d", preload_item[index], preload_bank[index]);
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      value = segment_copy(segment, copy);
      value[preload_item[index]-segment_first_item(segment)] = preload_value[index];
      set_segment_copy(segment, copy, value);
    end
  end
endtask

function automatic bae_item_t copy_item(input integer segment, input integer slot, input integer copy);
  segment_value_t value;
  value = segment_copy(segment, copy);
  return value[slot];
endfunction

function automatic reg corrected(input integer index);
  register_value_t register_values[0:COPIES-1];
  bae_item_t items[0:COPIES-1];
  integer copy;
  if (!flip_item[index]) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) register_values[copy] = register_copy(flip_target[index], copy);
    return register_values[flip_copy[index]] == ((register_values[0] & register_values[1]) |
        (register_values[1] & register_values[2]) | (register_values[2] & register_values[0]));
  end
  for (copy = 0; copy < COPIES; copy = copy + 1) items[copy] = copy_item(flip_target[index], flip_slot[index], copy);
  return items[flip_copy[index]] == ((items[0] & items[1]) | (items[1] & items[2]) | (items[2] & items[0]));
endfunction

function automatic string describe(input integer index);
  if (!flip_item[index]) begin
    return $sformatf("register %s %0d %0d", register_name(flip_target[index]), flip_copy[index],
                     flip_bit[index]);
  end
  return $sformatf("%s %0d %0d %0d %0d", ITEM_WORD, segment_bank(flip_target[index]),
                   segment_first_item(flip_target[index]) + flip_slot[index], flip_copy[index],
                   flip_bit[index]);
endfunction

task automatic flip(input integer index);
  register_value_t register_value;
  segment_value_t segment_value;
  segment_value_t flipped;
  if (!flip_item[index]) begin
    register_value = register_copy(flip_target[index], flip_copy[index]);
    set_register_copy(flip_target[index], flip_copy[index],
                      register_value ^ (register_value_t'(1) << flip_bit[index]));
    if (register_copy(flip_target[index], flip_copy[index]) == register_value)
      fail($sformatf("flip of %s did not land", describe(index)));
    register_flips = register_flips + 1;
  end else begin
    segment_value = segment_copy(flip_target[index], flip_copy[index]);
    flipped = segment_value;
    flipped[flip_slot[index]] = flipped[flip_slot[index]] ^ (bae_item_t'(1) << flip_bit[index]);
    set_segment_copy(flip_target[index], flip_copy[index], flipped);
    if (segment_copy(flip_target[index], flip_copy[index]) != flipped)
      fail($sformatf("flip of %s did not land", describe(index)));
    item_flips = item_flips + 1;
  end
  outstanding[outstanding_count] = index;
  outstanding_count = outstanding_count + 1;
  count_flip(index);
endtask

// Every flip must be voted out again within the bound of its kind
task automatic check_corrections();
  integer position;
  integer kept;
  integer index;
  integer age;
  kept = 0;
  for (position = 0; position < outstanding_count; position = position + 1) begin
    index = outstanding[position];
    age = cycle - flip_cycle[index];
    if (age > 0 && corrected(index)) begin
      if (age > repair_limit(index)) begin
        fail($sformatf("%s flipped in cycle %0d was repaired after %0d cycles, not within %0d",
                       describe(index), flip_cycle[index], age, repair_limit(index)));
      end
      if (!flip_item[index] && age > worst_register) worst_register = age;
      if (flip_item[index] && age > worst_item) worst_item = age;
    end else if (age >= CORRECTION_LIMIT) begin
      fail($sformatf("%s flipped in cycle %0d still differs from its vote after %0d cycles",
                     describe(index), flip_cycle[index], age));
    end else begin
      outstanding[kept] = index;
      kept = kept + 1;
    end
  end
  outstanding_count = kept;
endtask

// Closing checks and counts of both benches
task automatic finish_flips();
  if (outstanding_count != 0) fail($sformatf("%0d flips made too late to see their correction", outstanding_count));
  if (next_flip != flip_count) fail($sformatf("%0d flips past the last cycle", flip_count - next_flip));
  $display("upset replay: %0d flips (%0d register, %0d %s), %0d failures",
           register_flips + item_flips, register_flips, item_flips, ITEM_WORD, failures);
  $display("upset replay: worst correction %0d cycles (register %0d, %s %0d)",
           (worst_register > worst_item) ? worst_register : worst_item, worst_register, ITEM_WORD, worst_item);
  if (failures != 0) $fatal(1, "%s: %0d failures", BENCH, failures);
  $display("%s: no failures", BENCH);
  $finish;
endtask
