// Icarus testbench that replays a classifier RTL run on the synthesized netlist, with its flips
`timescale 1ns / 1ps

module bae_classifier_netlist_tb;

  localparam string BENCH = "bae_classifier_netlist_tb";
  localparam string ITEM_WORD = "item";

  // Repair bounds: a self-correcting register at the next edge, a reset
  // synchronizer copy within two, a tree item at the next scrub visit
  localparam integer REGISTER_LIMIT = 1;
  localparam integer SYNCHRONIZER_LIMIT = 2;
  localparam integer SCRUB_SEGMENTS = 32;
  localparam string RESET_SYNCHRONIZER = "u_reset.";

  // Copy access on the PDK's cell models, generated from the netlist
  `include "bae_upset_targets.svh"

  // Flips of every protected register and of each bank's segments
  integer register_flips_of[0:REGISTERS-1];
  integer bank_flips[0:1];

  reg asserted = 1'b0;
  integer unknown_cycles = 0;

  `include "bae_upset_replay.svh"

  // Ports
  reg [LINK_W-1:0] link_word = '0;
  reg link_sof = 1'b0;
  reg link_valid = 1'b0;
  reg scl = 1'b1;
  reg sda = 1'b1;
  reg [6:0] i2c_address = '0;
  wire [DECISION_W-1:0] decision;
  wire sda_oe;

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
      .i2c_address_i(i2c_address)
  );

  // Inputs of every cycle of the RTL run, from its first traced cycle
  reg input_valid[0:MAX_CYCLES-1];
  reg input_sof[0:MAX_CYCLES-1];
  reg [LINK_W-1:0] input_word[0:MAX_CYCLES-1];
  reg input_scl[0:MAX_CYCLES-1];
  reg input_sda[0:MAX_CYCLES-1];
  reg [6:0] input_address[0:MAX_CYCLES-1];

  // RTL trace: cycle rst_ni valid sof word scl sda address decision sda_oe
  task automatic read_fields(input integer file, input integer index);
    reg [LINK_W-1:0] word_value;
    reg [DECISION_W-1:0] decision_value;
    reg valid_value, sof_value, scl_value, sda_value, oe_value;
    reg [6:0] address_value;

    if ($fscanf(file, "%h %h %h %h %h %h %h %h", valid_value, sof_value, word_value, scl_value, sda_value,
                address_value, decision_value, oe_value) != 8) begin
      $fatal(1, "short trace line at cycle %0d", first_cycle + index);
    end
    input_valid[index] = valid_value;
    input_sof[index] = sof_value;
    input_word[index] = word_value;
    input_scl[index] = scl_value;
    input_sda[index] = sda_value;
    input_address[index] = address_value;
  endtask

  task automatic drive(input integer index);
    rst_n <= input_rst_n[index];
    link_valid <= input_valid[index];
    link_sof <= input_sof[index];
    link_word <= input_word[index];
    scl <= input_scl[index];
    sda <= input_sda[index];
    i2c_address <= input_address[index];
  endtask

  initial begin
    integer index;
    for (index = 0; index < REGISTERS; index = index + 1) register_flips_of[index] = 0;
    bank_flips[0] = 0;
    bank_flips[1] = 0;
  end

  function automatic integer repair_limit(input integer index);
    if (flip_item[index]) return SCRUB_SEGMENTS;
    if (starts_with(register_name(flip_target[index]), RESET_SYNCHRONIZER)) return SYNCHRONIZER_LIMIT;
    return REGISTER_LIMIT;
  endfunction

  function automatic void count_flip(input integer index);
    if (flip_item[index]) bank_flips[segment_bank(flip_target[index])] += 1;
    else register_flips_of[flip_target[index]] += 1;
  endfunction

  // Every output known from the first cycle of reset on
  always @(negedge clk) begin
    if (edges > 0) begin
      asserted = asserted || !rst_n;
      if (asserted && (^decision === 1'bx || ^sda_oe === 1'bx)) begin
        unknown_cycles = unknown_cycles + 1;
        fail($sformatf("unknown output, decision_o %h, sda_oe_o %h", decision, sda_oe));
      end
    end
  end

  task automatic write_trace_line();
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", link_valid, link_sof, link_word, scl, sda, i2c_address,
            decision, sda_oe);
  endtask

  task automatic finish_run();
    integer index;
    $fclose(trace_file);
    if (upsets_given) begin
      for (index = 0; index < REGISTERS; index = index + 1) begin
        $display("upset replay: %-40s %4d flips", register_name(index), register_flips_of[index]);
        if (register_flips_of[index] == 0) fail($sformatf("no flip in %s", register_name(index)));
      end
      for (index = 0; index < 2; index = index + 1) begin
        $display("upset replay: bank %0d segments %4d flips", index, bank_flips[index]);
        if (bank_flips[index] == 0) fail($sformatf("no flip in the segments of bank %0d", index));
      end
    end
    if (!asserted) fail("rst_ni never asserted");
    $display("%s: %0d cycles with an unknown output after rst_ni fell", BENCH, unknown_cycles);
    finish_flips();
  endtask

endmodule
