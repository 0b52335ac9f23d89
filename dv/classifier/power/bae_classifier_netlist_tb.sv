// Icarus testbench for the classifier netlist: ports of an RTL run replayed from an X start
`timescale 1ns / 1ps

module bae_classifier_netlist_tb;

  localparam real HALF_PERIOD = 7.8125;
  localparam integer MAX_ITEMS = 1024;
  localparam integer MAX_CYCLES = 65536;
  localparam integer FIRST_RESET_CYCLES = 8;
  localparam integer PRELOAD_CYCLE = 3;
  localparam [6:0] TARGET_ADDRESS = 7'h2B;

  // Preload values, forced onto the netlist's tree copies
  reg [7:0] preload_value[0:1][0:MAX_ITEMS-1];

  // Netlist shape and tree copy access, generated from the netlist
  `include "bae_classifier_netlist_access.svh"

  // Clock and cycle count. rst_ni falls after 1 ns and rises in cycle 0.
  reg clk = 1'b0;
  integer edges = 0;
  integer cycle;

  always #(HALF_PERIOD) clk = ~clk;

  always @(*) cycle = edges - FIRST_RESET_CYCLES;

  // Ports
  reg power_up = 1'b1;
  reg rst_q = 1'b0;
  wire rst_n = power_up || rst_q;
  reg [LINK_W-1:0] link_word = '0;
  reg link_sof = 1'b0;
  reg link_valid = 1'b0;
  reg scl = 1'b1;
  reg sda = 1'b1;
  wire sda_oe;
  wire [DECISION_W-1:0] decision;

  bae_classifier dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_word_i  (link_word),
      .link_sof_i   (link_sof),
      .link_valid_i (link_valid),
      .decision_o   (decision),
      .scl_i        (scl),
      .sda_i        (sda),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(TARGET_ADDRESS)
  );

  // Ports of every cycle from 0, as the RTL run saw them
  reg [LINK_W-1:0] port_word[0:MAX_CYCLES-1];
  reg [3:0] port_bits[0:MAX_CYCLES-1];
  integer port_cycles = 0;
  integer total_cycles = -1;
  `include "bae_netlist_words.svh"

  // Build, length and preloads; the link words and transfers come with the ports
  task automatic read_scenario(input string path);
    integer file;
    integer bank;
    integer item;
    string  keyword;
    string  build_name;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "scenario: cannot open %s", path);
    for (item = 0; item < MAX_ITEMS; item = item + 1) begin
      preload_value[0][item] = 8'h00;
      preload_value[1][item] = 8'h00;
    end

    forever begin
      if ($fgets(line, file) == 0) break;
      position = 0;
      keyword  = next_word();
      if (keyword == "build") begin
        build_name = next_word();
        if ((build_name == "small") != (LINK_W == 12)) begin
          $fatal(1, "scenario: build %s on a netlist with %0d-bit link words", build_name, LINK_W);
        end
      end else if (keyword == "cycles") begin
        total_cycles = decimal_value(next_word());
      end else if (keyword == "preload") begin
        bank = decimal_value(next_word());
        item = decimal_value(next_word());
        if (bank > 1 || item >= ITEMS) $fatal(1, "scenario: no item %0d in bank %0d", item, bank);
        preload_value[bank][item] = hex_value(next_word());
      end
    end
    $fclose(file);
    if (total_cycles < 0) $fatal(1, "scenario: no cycles given");
  endtask

  task automatic read_ports(input string path);
    integer file;
    integer fields;
    reg valid;
    reg sof;
    reg [LINK_W-1:0] word;
    reg scl_bit;
    reg sda_bit;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "ports: cannot open %s", path);
    forever begin
      fields = $fscanf(file, "%h %h %h %h %h\n", valid, sof, word, scl_bit, sda_bit);
      if (fields != 5) break;
      if (port_cycles >= MAX_CYCLES) $fatal(1, "ports: more than %0d cycles", MAX_CYCLES);
      port_word[port_cycles] = word;
      port_bits[port_cycles] = {valid, sof, scl_bit, sda_bit};
      port_cycles = port_cycles + 1;
    end
    $fclose(file);
  endtask

  // Checks and results
  integer trace_file = 0;
  integer unknown_cycles = 0;
  integer first_known = 0;
  integer decisions = 0;

  initial begin
    string scenario_path;
    string ports_path;
    string trace_path;

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=PATH");
    if (!$value$plusargs("ports=%s", ports_path)) $fatal(1, "no +ports=PATH");
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace=PATH");
    read_scenario(scenario_path);
    read_ports(ports_path);
    if (port_cycles < total_cycles) begin
      $fatal(1, "ports: %0d cycles, the scenario runs %0d", port_cycles, total_cycles);
    end
    read_dump_window();
    trace_file = $fopen(trace_path, "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", trace_path);

    // Every flop starts at X
    #1;
    power_up = 1'b0;
  end

  // Inputs of the next cycle
  always @(posedge clk) begin
    integer next;

    next = edges + 1 - FIRST_RESET_CYCLES;
    edges <= edges + 1;
    rst_q <= next >= 0;
    if (next >= 0 && next < port_cycles) begin
      link_word  <= port_word[next];
      {link_valid, link_sof, scl, sda} <= port_bits[next];
    end
  end

  `include "bae_netlist_run.svh"

  task automatic check_outputs();
    if ((^{decision, sda_oe}) === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      first_known = cycle + 1;
      if (cycle >= 0 && unknown_cycles <= 10) begin
        $display("%%Error: bae_classifier_netlist_tb, cycle %0d: unknown output %h %b", cycle,
                 decision, sda_oe);
      end
    end
    if (decision[DECISION_W-1] === 1'b1) decisions = decisions + 1;
  endtask

  task automatic write_trace_line();
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", link_valid, link_sof, link_word, scl, sda,
            TARGET_ADDRESS, decision, sda_oe);
  endtask

  task automatic finish_run();
    $fclose(trace_file);
    if (vcd_start >= 0) $dumpflush;
    $display(
        "bae_classifier_netlist_tb: %0d cycles traced from cycle %0d, %0d decisions, outputs known from cycle %0d",
        total_cycles + FIRST_RESET_CYCLES - 1, 1 - FIRST_RESET_CYCLES, decisions, first_known);
    if (first_known > 0) begin
      $fatal(1, "bae_classifier_netlist_tb: an output was unknown after reset");
    end
    $display("bae_classifier_netlist_tb: no failures");
    $finish;
  endtask

endmodule
