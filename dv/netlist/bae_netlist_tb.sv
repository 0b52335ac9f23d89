// Icarus testbench for the synthesized netlist: scenario frames from an X start
`timescale 1ns / 1ps

module bae_netlist_tb;

  localparam real HALF_PERIOD = 7.8125;
  localparam integer MAX_FRAMES = 4096;
  localparam integer MAX_ITEMS = 2048;
  localparam integer SAMPLE_W = 12;
  localparam integer CHANNELS_PER_LANE = 16;
  localparam integer WORDS_PER_FRAME = 8;
  localparam integer WORD_BITS = 32;
  localparam integer FIRST_WORD_CYCLE = 2;
  localparam integer FCMD_WORD_BITS = 8;
  localparam integer PRELOAD_CYCLE = 3;
  localparam [7:0] IDLE_CODE = 8'h5A;
  localparam [6:0] TARGET_ADDRESS = 7'h2A;
  localparam [3:0] START_HEADER = 4'b1010;
  localparam [3:0] NEXT_HEADER = 4'b0101;

  // Preload values, forced onto the netlist's weight copies
  reg [7:0] preload_value[0:1][0:MAX_ITEMS-1];

  // Netlist shape and weight copy access, generated from the netlist
  `include "bae_netlist_access.svh"

  localparam integer CHANNELS = LANES * CHANNELS_PER_LANE;
  localparam [LINK_W-1:0] IDLE_WORD = {4'b0101, {(LINK_W - 4) {1'b0}}};

  // Clock and cycle count
  reg clk = 1'b0;
  integer edges = 0;
  integer first_release = 0;
  integer cycle;

  always #(HALF_PERIOD) clk = ~clk;

  always @(*) cycle = edges - first_release;

  // Ports
  reg power_up = 1'b1;
  reg rst_q = 1'b0;
  wire rst_n = power_up || rst_q;
  reg [LANES*WORD_BITS-1:0] lane_word = '0;
  reg fcmd = IDLE_CODE[7];
  wire scl = 1'b1;
  wire sda;
  wire sda_oe;
  wire [LINK_W-1:0] link_word;
  wire link_sof;
  wire link_valid;

  // No master drives SDA, so the bus follows the target's pull-down
  assign sda = !sda_oe;

  bae_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lane_word_i  (lane_word),
      .fcmd_i       (fcmd),
      .scl_i        (scl),
      .sda_i        (sda),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(TARGET_ADDRESS),
      .link_word_o  (link_word),
      .link_sof_o   (link_sof),
      .link_valid_o (link_valid)
  );

  // Scenario
  reg [SAMPLE_W-1:0] frames[0:MAX_FRAMES-1][0:CHANNELS-1];
  integer frame_count = 0;
  integer total_cycles = -1;
  integer fcmd_phase = 0;
  integer delay[0:LANES-1];
  `include "bae_netlist_words.svh"

  task automatic read_scenario(input string path);
    integer file;
    integer lane;
    integer bank;
    integer item;
    integer channel;
    string  keyword;
    string  build_name;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "scenario: cannot open %s", path);
    for (lane = 0; lane < LANES; lane = lane + 1) delay[lane] = 0;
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
        if ((build_name == "small") != (LANES == 1)) begin
          $fatal(1, "scenario: build %s on a netlist of %0d lanes", build_name, LANES);
        end
      end else if (keyword == "cycles") begin
        total_cycles = decimal_value(next_word());
      end else if (keyword == "fcmd_phase") begin
        fcmd_phase = decimal_value(next_word()) % FCMD_WORD_BITS;
      end else if (keyword == "lane") begin
        lane = decimal_value(next_word());
        if (lane < 0 || lane >= LANES) $fatal(1, "scenario: no lane %0d", lane);
        delay[lane] = decimal_value(next_word());
        if (decimal_value(next_word()) == 0) $fatal(1, "scenario: lane %0d disabled", lane);
      end else if (keyword == "preload") begin
        bank = decimal_value(next_word());
        item = decimal_value(next_word());
        if (bank > 1 || item >= ITEMS) $fatal(1, "scenario: no item %0d in bank %0d", item, bank);
        preload_value[bank][item] = hex_value(next_word());
      end else if (keyword == "frame") begin
        if (frame_count >= MAX_FRAMES) $fatal(1, "scenario: more than %0d frames", MAX_FRAMES);
        for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
          frames[frame_count][channel] = hex_value(next_word());
        end
        frame_count = frame_count + 1;
      end else if (keyword != "" && keyword != "i2c_timing") begin
        // Events need the full bench of make test-top
        $fatal(1, "scenario: %s is not played on the netlist bench", keyword);
      end
    end
    $fclose(file);
    if (total_cycles < 0) $fatal(1, "scenario: no cycles given");
  endtask

  // Deserializer
  function automatic [WORD_BITS-1:0] stream_word(input integer lane, input integer index);
    integer frame;
    integer word;
    if (index < 0 || index >= frame_count * WORDS_PER_FRAME) return '0;
    frame = index / WORDS_PER_FRAME;
    word  = index % WORDS_PER_FRAME;
    return {
      (word == 0) ? START_HEADER : NEXT_HEADER,
      4'b0000,
      frames[frame][CHANNELS_PER_LANE*lane+2*word+1],
      frames[frame][CHANNELS_PER_LANE*lane+2*word]
    };
  endfunction

  // Raw word m holds stream bits 32m - d to 32m - d + 31
  function automatic [WORD_BITS-1:0] raw_word(input integer lane, input integer at);
    integer first_bit;
    integer index;
    integer shift;
    reg [2*WORD_BITS-1:0] pair;
    first_bit = (at - FIRST_WORD_CYCLE) * WORD_BITS - delay[lane];
    index = (first_bit >= 0) ? first_bit / WORD_BITS : -((-first_bit + WORD_BITS - 1) / WORD_BITS);
    shift = first_bit - index * WORD_BITS;
    pair = {stream_word(lane, index), stream_word(lane, index + 1)};
    return pair >> (WORD_BITS - shift);
  endfunction

  // Checks and results
  integer trace_file = 0;
  integer errors = 0;
  integer unknown_cycles = 0;
  integer first_known = 0;
  integer frames_seen = 0;

  task automatic error(input string message);
    errors = errors + 1;
    if (errors <= 10) $display("%%Error: bae_netlist_tb, cycle %0d: %s", cycle, message);
  endtask

  initial begin
    string scenario_path;
    string trace_path;

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=PATH");
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace=PATH");
    read_scenario(scenario_path);
    read_dump_window();
    trace_file = $fopen(trace_path, "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", trace_path);

    // As in the bench of make test-top, the length of the first reset puts
    // the command words in the scenario's phase
    first_release = 2 * FCMD_WORD_BITS - fcmd_phase;
    first_known   = 1 - first_release;

    // Every flop starts at X, and rst_ni falls after 1 ns
    #1;
    power_up = 1'b0;
  end

  // Inputs of the next cycle
  always @(posedge clk) begin
    integer lane;
    integer next;

    next = edges + 1 - first_release;
    edges <= edges + 1;
    rst_q <= next >= 0;
    fcmd  <= IDLE_CODE[FCMD_WORD_BITS-1-((edges+1)%FCMD_WORD_BITS)];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_word[lane*WORD_BITS+:WORD_BITS] <= (next >= FIRST_WORD_CYCLE) ? raw_word(lane, next) :
          '0;
    end
  end

  `include "bae_netlist_run.svh"

  task automatic check_outputs();
    if ((^{link_valid, link_sof, sda_oe}) === 1'bx || (^link_word) === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      first_known = cycle + 1;
      error($sformatf("unknown output %h %b %b %b", link_word, link_sof, link_valid, sda_oe));
    end else if (link_valid !== 1'b1 && link_word !== IDLE_WORD) begin
      error($sformatf("idle word %h", link_word));
    end
    if (link_sof === 1'b1) frames_seen = frames_seen + 1;
  endtask

  task automatic write_trace_line();
    integer lane;
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      $fwrite(trace_file, " %h", lane_word[lane*WORD_BITS+:WORD_BITS]);
    end
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", fcmd, scl, sda, TARGET_ADDRESS, link_word,
            link_sof, link_valid, sda_oe);
  endtask

  task automatic finish_run();
    $fclose(trace_file);
    if (vcd_start >= 0) $dumpflush;
    $display(
        "bae_netlist_tb: %0d cycles traced from cycle %0d, %0d frames, outputs known from cycle %0d",
        total_cycles + first_release - 1, 1 - first_release, frames_seen, first_known);
    if (unknown_cycles != 0 || errors != 0) begin
      $fatal(1, "bae_netlist_tb: %0d cycles with an unknown output, %0d errors", unknown_cycles,
             errors);
    end
    $display("bae_netlist_tb: no failures");
    $finish;
  endtask

endmodule
