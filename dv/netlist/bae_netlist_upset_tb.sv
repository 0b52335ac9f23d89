// Icarus testbench that replays an RTL run of a case on the synthesized netlist, with its flips
`timescale 1ns / 1ps

module bae_netlist_upset_tb;

  localparam real HALF_PERIOD = 7.8125;
  localparam integer COPIES = 3;
  localparam integer CORRECTION_LIMIT = 64;
  localparam integer PRELOAD_CYCLE = 3;
  localparam integer WORD_BITS = 32;
  localparam integer MAX_CYCLES = 1 << 17;
  localparam integer MAX_FLIPS = 1 << 15;
  localparam integer MAX_PRELOADS = 4096;

  // Copy access on the Liberty cell models, generated from the netlist
  `include "bae_upset_targets.svh"

  // Clock and cycle count
  reg clk = 1'b0;
  integer edges = 0;
  integer first_release = 0;
  integer cycle;

  always #(HALF_PERIOD) clk = ~clk;

  always @(*) cycle = edges - first_release;

  // Ports
  reg rst_n = 1'b1;
  reg [LANES*WORD_BITS-1:0] lane_word = '0;
  reg fcmd = 1'b0;
  reg scl = 1'b1;
  reg sda = 1'b1;
  reg [6:0] i2c_address = '0;
  wire sda_oe;
  wire [LINK_W-1:0] link_word;
  wire link_sof;
  wire link_valid;

  bae_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lane_word_i  (lane_word),
      .fcmd_i       (fcmd),
      .scl_i        (scl),
      .sda_i        (sda),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(i2c_address),
      .link_word_o  (link_word),
      .link_sof_o   (link_sof),
      .link_valid_o (link_valid)
  );

  // Inputs of every cycle of the RTL run, from its first traced cycle
  reg [LANES*WORD_BITS-1:0] input_lane_word[0:MAX_CYCLES-1];
  reg input_rst_n[0:MAX_CYCLES-1];
  reg input_fcmd[0:MAX_CYCLES-1];
  reg input_scl[0:MAX_CYCLES-1];
  reg input_sda[0:MAX_CYCLES-1];
  reg [6:0] input_address[0:MAX_CYCLES-1];
  integer first_cycle;
  integer last_cycle;

  // Flips of the RTL run, in cycle order
  integer flip_cycle[0:MAX_FLIPS-1];
  reg flip_weight[0:MAX_FLIPS-1];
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

  // Kinds of protected group that the run must flip, and two that it may
  localparam integer KINDS = 15;
  localparam integer REQUIRED_KINDS = 13;
  integer kind_flips[0:KINDS-1];

  integer trace_file = 0;
  integer failures = 0;
  integer register_flips = 0;
  integer weight_flips = 0;
  integer worst_register = 0;
  integer worst_weight = 0;
  integer release_cycle = 0;
  reg last_rst_n = 1'b1;

  task automatic fail(input string message);
    failures = failures + 1;
    if (failures <= 20) $display("%%Error: bae_netlist_upset_tb, cycle %0d: %s", cycle, message);
  endtask

  // Signed decimal cycle, or a hexadecimal one as the trace writes it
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

  task automatic read_trace(input string path);
    integer file;
    integer fields;
    integer lane;
    integer at;
    string cycle_text;
    reg [WORD_BITS-1:0] word;
    reg [LINK_W-1:0] link_value;
    reg rst_value, fcmd_value, scl_value, sda_value, bit_value;
    reg [6:0] address_value;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    first_cycle = 0;
    last_cycle = 0;
    forever begin
      fields = $fscanf(file, "%s %h", cycle_text, rst_value);
      if (fields != 2) break;
      at = trace_cycle(cycle_text);
      if (last_cycle == 0 && first_cycle == 0) first_cycle = at;
      else if (at != last_cycle + 1) $fatal(1, "%s: cycle %0d follows %0d", path, at, last_cycle);
      if (at - first_cycle >= MAX_CYCLES) $fatal(1, "%s: more than %0d cycles", path, MAX_CYCLES);
      last_cycle = at;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if ($fscanf(file, "%h", word) != 1) $fatal(1, "%s: short line at cycle %0d", path, at);
        input_lane_word[at-first_cycle][lane*WORD_BITS+:WORD_BITS] = word;
      end
      if ($fscanf(file, "%h %h %h %h %h %h %h %h", fcmd_value, scl_value, sda_value, address_value,
                  link_value, bit_value, bit_value, bit_value) != 8) begin
        $fatal(1, "%s: short line at cycle %0d", path, at);
      end
      input_rst_n[at-first_cycle] = rst_value;
      input_fcmd[at-first_cycle] = fcmd_value;
      input_scl[at-first_cycle] = scl_value;
      input_sda[at-first_cycle] = sda_value;
      input_address[at-first_cycle] = address_value;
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

  function automatic string kind_name(input integer kind);
    case (kind)
      0: return "sequencer";
      1: return "input capture stage controls";
      2: return "conv stage controls";
      3: return "dense stage controls";
      4: return "framer stage controls";
      5: return "framer state";
      6: return "bank 0 segments";
      7: return "bank 1 segments";
      8: return "I2C bus state";
      9: return "register file";
      10: return "fast-command decoder";
      11: return "reset synchronizers";
      12: return "lane state";
      13: return "other input capture state";
      default: return "other weight store registers";
    endcase
  endfunction

  // As the stage control groups of dv/model/scenario.py
  function automatic integer kind_of(input integer index);
    string name;
    if (flip_weight[index]) return (segment_bank(flip_target[index]) == 0) ? 6 : 7;
    name = register_name(flip_target[index]);
    if (starts_with(name, "u_sequencer.")) return 0;
    if (starts_with(name, "u_input_capture.g_lane[")) return 12;
    if (name == "u_input_capture.u_frame_enable" || name == "u_input_capture.u_good") return 13;
    if (starts_with(name, "u_input_capture.")) return 1;
    if (starts_with(name, "u_mac_array.u_conv_layer.")) return 2;
    if (starts_with(name, "u_mac_array.u_dense_layer.")) return 3;
    if (name == "u_framer.u_pointer" || name == "u_framer.u_sending" || name == "u_framer.u_word" ||
        name == "u_framer.u_counter") begin
      return 5;
    end
    if (starts_with(name, "u_framer.")) return 4;
    if (starts_with(name, "u_i2c_target.u_regs.")) return 9;
    if (starts_with(name, "u_i2c_target.")) return 8;
    if (starts_with(name, "u_fcmd_decoder.")) return 10;
    if (starts_with(name, "u_cfg_reset.") || starts_with(name, "u_core_reset.")) return 11;
    return 14;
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
  // weight <bank> <item> <copy> <bit>
  task automatic read_upsets(input string path);
    integer file;
    integer at;
    integer bank;
    integer item;
    integer copy;
    integer bit_index;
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
        flip_weight[flip_count] = 1'b0;
        flip_target[flip_count] = register_index(name);
        flip_slot[flip_count] = 0;
        if (flip_target[flip_count] < 0) $fatal(1, "no register %s in the netlist", name);
        if (bit_index >= register_width(flip_target[flip_count])) $fatal(1, "%s has no bit %0d", name, bit_index);
      end else if (kind == "weight" &&
                   $sscanf(line, "%d %s %d %d %d %d", at, kind, bank, item, copy, bit_index) == 6) begin
        flip_weight[flip_count] = 1'b1;
        flip_target[flip_count] = segment_index(bank, item);
        if (flip_target[flip_count] < 0) $fatal(1, "no item %0d of bank %0d in the netlist", item, bank);
        flip_slot[flip_count] = item - segment_first_item(flip_target[flip_count]);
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
    integer kind;

    for (kind = 0; kind < KINDS; kind = kind + 1) kind_flips[kind] = 0;
    if (!$value$plusargs("rtl_trace=%s", trace_path)) $fatal(1, "no +rtl_trace=PATH");
    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=PATH");
    if (!$value$plusargs("upsets=%s", upsets_path)) $fatal(1, "no +upsets=PATH");
    if (!$value$plusargs("trace=%s", output_path)) $fatal(1, "no +trace=PATH");
    read_trace(trace_path);
    read_scenario(scenario_path);
    read_upsets(upsets_path);
    trace_file = $fopen(output_path, "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", output_path);
    $display("bae_netlist_upset_tb: cycles %0d to %0d, %0d preloads, %0d flips", first_cycle, last_cycle,
             preload_count, flip_count);

    // The RTL bench traces from its second edge on
    first_release = 1 - first_cycle;
    drive(first_cycle);
  end

  task automatic drive(input integer at);
    rst_n <= input_rst_n[at-first_cycle];
    lane_word <= input_lane_word[at-first_cycle];
    fcmd <= input_fcmd[at-first_cycle];
    scl <= input_scl[at-first_cycle];
    sda <= input_sda[at-first_cycle];
    i2c_address <= input_address[at-first_cycle];
  endtask

  // Inputs of the next cycle, from the edge that starts it
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges + 1 - first_release <= last_cycle) drive(edges + 1 - first_release);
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
    if (!flip_weight[index]) begin
      for (copy = 0; copy < COPIES; copy = copy + 1) register_values[copy] = register_copy(flip_target[index], copy);
      return register_values[flip_copy[index]] == ((register_values[0] & register_values[1]) |
          (register_values[1] & register_values[2]) | (register_values[2] & register_values[0]));
    end
    for (copy = 0; copy < COPIES; copy = copy + 1) items[copy] = copy_item(flip_target[index], flip_slot[index], copy);
    return items[flip_copy[index]] == ((items[0] & items[1]) | (items[1] & items[2]) | (items[2] & items[0]));
  endfunction

  function automatic string describe(input integer index);
    if (!flip_weight[index]) begin
      return $sformatf("register %s %0d %0d", register_name(flip_target[index]), flip_copy[index],
                       flip_bit[index]);
    end
    return $sformatf("weight %0d %0d %0d %0d", segment_bank(flip_target[index]),
                     segment_first_item(flip_target[index]) + flip_slot[index], flip_copy[index],
                     flip_bit[index]);
  endfunction

  task automatic flip(input integer index);
    register_value_t register_value;
    segment_value_t segment_value;
    segment_value_t flipped;
    if (!flip_weight[index]) begin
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
      weight_flips = weight_flips + 1;
    end
    outstanding[outstanding_count] = index;
    outstanding_count = outstanding_count + 1;
    kind_flips[kind_of(index)] = kind_flips[kind_of(index)] + 1;
  endtask

  // Every flip must be voted out again within the limit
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
        if (!flip_weight[index] && age > worst_register) worst_register = age;
        if (flip_weight[index] && age > worst_weight) worst_weight = age;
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

  task automatic write_trace_line();
    integer lane;
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      $fwrite(trace_file, " %h", lane_word[lane*WORD_BITS+:WORD_BITS]);
    end
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", fcmd, scl, sda, i2c_address, link_word,
            link_sof, link_valid, sda_oe);
  endtask

  task automatic finish_run();
    integer kind;
    $fclose(trace_file);
    for (kind = 0; kind < KINDS; kind = kind + 1) begin
      $display("upset replay: flips in %s: %0d", kind_name(kind), kind_flips[kind]);
      if (kind < REQUIRED_KINDS && kind_flips[kind] == 0) fail($sformatf("no flip in %s", kind_name(kind)));
    end
    if (outstanding_count != 0) fail($sformatf("%0d flips made too late to see their correction", outstanding_count));
    if (next_flip != flip_count) fail($sformatf("%0d flips past the last cycle", flip_count - next_flip));
    $display("upset replay: %0d flips (%0d register, %0d weight), %0d failures",
             register_flips + weight_flips, register_flips, weight_flips, failures);
    $display("upset replay: worst correction %0d cycles (register %0d, weight %0d)",
             (worst_register > worst_weight) ? worst_register : worst_weight, worst_register, worst_weight);
    if (failures != 0) $fatal(1, "bae_netlist_upset_tb: %0d failures", failures);
    $display("bae_netlist_upset_tb: no failures");
    $finish;
  endtask

endmodule
