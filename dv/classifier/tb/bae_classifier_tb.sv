// Trigger classifier top-level testbench
module bae_classifier_tb
  import bae_classifier_pkg::*;
  import bae_scenario_pkg::*;
;

  localparam realtime HALF_PERIOD = 7.8125ns;
  localparam logic [6:0] TARGET_ADDRESS = 7'h2B;
  localparam int PRELOAD_CYCLE = 3;
  localparam int ASSERT_EDGE = 40;
  localparam int FIRST_RESET_CYCLES = 8;
  localparam bae_pkg::bae_link_word_t IDLE_WORD = bae_pkg::IDLE_WORD;

  // Clock and cycle count
  logic clk;
  int   edges = 0;
  logic reset_seen = 1'b0;
  int   first_release = ASSERT_EDGE + FIRST_RESET_CYCLES;
  int   cycle;

  assign cycle = edges - first_release;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Ports
  logic                          rst_q = 1'b1;
  logic                          rst_n;
  bae_pkg::bae_link_word_t       link_word = IDLE_WORD;
  logic                          link_sof = 1'b0;
  logic                          link_valid = 1'b0;
  bae_decision_t                 decision;
  logic                          scl;
  logic                          sda;
  logic                          sda_oe;
  logic                    [6:0] i2c_address = TARGET_ADDRESS;

  assign rst_n = rst_q;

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

  // Bus-functional models
  bae_i2c_master i2c_master (
      .clk_i          (clk),
      .target_sda_oe_i(sda_oe),
      .scl_o          (scl),
      .sda_o          (sda)
  );

  bae_tree_backdoor tree_backdoor ();

  bae_decision_monitor decision_monitor (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .started_i (reset_seen),
      .cycle_i   (cycle),
      .decision_i(decision),
      .sda_oe_i  (sda_oe)
  );

  // Scenario
  typedef struct packed {
    logic                    valid;
    logic                    sof;
    bae_pkg::bae_link_word_t word;
  } link_beat_t;

  scenario_schedule schedule = new('{"flip"});
  int total_cycles;
  link_beat_t link_at[int];
  int reset_until = 0;
  string i2c_requests[$];
  event i2c_request;
  int trace_file;

  function automatic void read_scenario(input string path);
    int file;
    string line;
    string words[$];

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "scenario: cannot open %s", path);

    forever begin
      if ($fgets(line, file) == 0) break;
      split(line, words);
      if (words.size() == 0 || schedule.read_item(words)) continue;

      case (words[0])
        "build": check_build(words, TREES == 16);

        // Strap pins, set before the first edge and static from then on
        "i2c_strap": begin
          expect_words(words, 2);
          i2c_address = 7'(hex_number(words[1]));
        end

        "link": begin
          link_beat_t beat;

          expect_words(words, 5);
          if (number(words[1]) < 0) $fatal(1, "scenario: link word before cycle 0");
          beat.valid = number(words[2]) != 0;
          beat.sof = number(words[3]) != 0;
          beat.word = bae_pkg::bae_link_word_t'(hex_number(words[4]));
          link_at[number(words[1])] = beat;
        end

        default: $fatal(1, "scenario: unknown item %s", words[0]);
      endcase
    end
    $fclose(file);

    total_cycles = schedule.total_cycles;
    if (total_cycles < 0) $fatal(1, "scenario: no cycles given");
  endfunction

  // Main sequence
  initial begin
    string scenario_path;
    string trace_path;

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=PATH");
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace=PATH");
    read_scenario(scenario_path);
    trace_file = $fopen(trace_path, "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", trace_path);

    // The design's assertions hold only once rst_ni has been asserted
    i2c_master.hold_checks = 1'b1;
    #1ns;
    $assertoff;

    i2c_master.set_cycles(schedule.i2c_timing);
  end

  // Count, reset, link and trace at each edge
  //
  // rst_ni stays high from time zero for ASSERT_EDGE - 1 cycles, so that a
  // reset synchronizer that starts low from a random state has released
  // before rst_ni falls.
  always @(posedge clk) begin
    link_beat_t beat;

    if (edges > 0) write_trace_line();
    if (cycle == total_cycles - 1) finish_run();

    edges <= edges + 1;
    rst_q <= edges + 1 < ASSERT_EDGE || (cycle + 1 >= 0 && cycle + 1 >= reset_until);
    if (!rst_n && !reset_seen) begin
      reset_seen <= 1'b1;
      i2c_master.hold_checks <= 1'b0;
      $asserton;
    end

    beat = link_at.exists(cycle + 1) ? link_at[cycle+1] : '{1'b0, 1'b0, IDLE_WORD};
    link_valid <= beat.valid;
    link_sof   <= beat.sof;
    link_word  <= beat.word;
  end

  // Store contents are deposited mid-cycle, so a flip in cycle n is seen at
  // edge n + 1. Preloads wait until the store has left reset. Every other
  // event is taken half a cycle early, so that it is driven from the edge
  // that starts its cycle.
  always @(negedge clk) begin
    string text;

    if (rst_n && (cycle == PRELOAD_CYCLE ||
                  (reset_until > 0 && cycle == reset_until + PRELOAD_CYCLE))) begin
      apply_preloads();
    end
    while (schedule.next_flip(cycle, text)) run_event(text);
    while (schedule.next_event(cycle + 1, text)) run_event(text);
  end

  task automatic apply_preloads();
    foreach (schedule.preload_bank[i]) begin
      tree_backdoor.preload(schedule.preload_bank[i], schedule.preload_item[i],
                            8'(schedule.preload_value[i]));
    end
  endtask

  task automatic run_event(input string text);
    string words[$];

    split(text, words);
    $display("cycle %0d: %s", (words[0] == "flip") ? cycle : cycle + 1, text);
    case (words[0])
      "i2c_write", "i2c_read", "i2c_address": begin
        i2c_requests.push_back(text);
        ->i2c_request;
      end

      "reset": begin
        expect_words(words, 2);
        reset_until = cycle + 1 + number(words[1]);
      end

      "flip": begin
        expect_words(words, 5);
        tree_backdoor.flip(number(words[1]), number(words[2]), number(words[3]), number(words[4]));
      end

      default: $fatal(1, "scenario: unknown event %s", words[0]);
    endcase
  endtask

  // I2C transfers, one at a time. An i2c_address request sends the
  // transfers after it to another target address.
  initial begin
    string words[$];
    logic [7:0] data[$];
    logic acks[$];
    string line;
    logic [6:0] address;

    address = TARGET_ADDRESS;
    forever begin
      while (i2c_requests.size() == 0) @(i2c_request);
      split(i2c_requests.pop_front(), words);
      data = {};
      acks = {};

      case (words[0])
        "i2c_address": begin
          expect_words(words, 2);
          address = 7'(number(words[1]));
        end

        "i2c_write": begin
          for (int i = 2; i < words.size(); i++) data.push_back(8'(hex_number(words[i])));
          i2c_master.write_registers(address, 16'(number(words[1])), data, acks);
        end

        "i2c_read": begin
          i2c_master.read_registers(address, 16'(number(words[1])), number(words[2]), data, acks);
        end

        default: $fatal(1, "scenario: unknown I2C request %s", words[0]);
      endcase

      line = "";
      foreach (acks[i]) line = {line, acks[i] ? " ack" : " nack"};
      foreach (data[i]) line = {line, $sformatf(" %02h", data[i])};
      $display("cycle %0d: %s 0x%04h done,%s", cycle, words[0], 16'(number(words[1])), line);
    end
  end

  // One line per cycle, ports as seen in that cycle
  function automatic void write_trace_line();
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", link_valid, link_sof, link_word, scl, sda,
            i2c_address, decision, sda_oe);
  endfunction

  function automatic void finish_run();
    int failures;

    $fclose(trace_file);
    failures = decision_monitor.report() + int'(i2c_master.errors);
    if (failures != 0) $fatal(1, "bae_classifier_tb: %0d failures", failures);
    $display("bae_classifier_tb: %0d cycles, no failures", total_cycles);
    $finish;
  endfunction

endmodule
