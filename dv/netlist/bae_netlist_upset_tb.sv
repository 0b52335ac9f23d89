// Icarus testbench that replays an RTL run of a case on the synthesized netlist, with its flips
`timescale 1ns / 1ps

module bae_netlist_upset_tb;

  localparam integer WORD_BITS = 32;
  localparam string BENCH = "bae_netlist_upset_tb";
  localparam string ITEM_WORD = "weight";

  // Copy access on the PDK's cell models, generated from the netlist
  `include "bae_upset_targets.svh"

  // Kinds of protected group that the run must flip, and two that it may
  localparam integer KINDS = 15;
  localparam integer REQUIRED_KINDS = 13;
  integer kind_flips[0:KINDS-1];

  `include "bae_upset_replay.svh"

  // Ports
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
  reg input_fcmd[0:MAX_CYCLES-1];
  reg input_scl[0:MAX_CYCLES-1];
  reg input_sda[0:MAX_CYCLES-1];
  reg [6:0] input_address[0:MAX_CYCLES-1];

  // RTL trace: cycle rst_ni, the lanes' words, fcmd scl sda address and the outputs
  task automatic read_fields(input integer file, input integer index);
    integer lane;
    reg [WORD_BITS-1:0] word;
    reg [LINK_W-1:0] link_value;
    reg fcmd_value, scl_value, sda_value, bit_value;
    reg [6:0] address_value;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if ($fscanf(file, "%h", word) != 1) $fatal(1, "short trace line at cycle %0d", first_cycle + index);
      input_lane_word[index][lane*WORD_BITS+:WORD_BITS] = word;
    end
    if ($fscanf(file, "%h %h %h %h %h %h %h %h", fcmd_value, scl_value, sda_value, address_value, link_value,
                bit_value, bit_value, bit_value) != 8) begin
      $fatal(1, "short trace line at cycle %0d", first_cycle + index);
    end
    input_fcmd[index] = fcmd_value;
    input_scl[index] = scl_value;
    input_sda[index] = sda_value;
    input_address[index] = address_value;
  endtask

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
    if (flip_item[index]) return (segment_bank(flip_target[index]) == 0) ? 6 : 7;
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

  initial begin
    integer kind;
    for (kind = 0; kind < KINDS; kind = kind + 1) kind_flips[kind] = 0;
  end

  task automatic drive(input integer index);
    rst_n <= input_rst_n[index];
    lane_word <= input_lane_word[index];
    fcmd <= input_fcmd[index];
    scl <= input_scl[index];
    sda <= input_sda[index];
    i2c_address <= input_address[index];
  endtask

  // Every flip is voted out within the specification's 64 cycles
  function automatic integer repair_limit(input integer index);
    return CORRECTION_LIMIT;
  endfunction

  function automatic void count_flip(input integer index);
    kind_flips[kind_of(index)] = kind_flips[kind_of(index)] + 1;
  endfunction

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
    finish_flips();
  endtask

endmodule
