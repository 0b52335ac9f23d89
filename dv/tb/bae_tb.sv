// Top-level testbench
module bae_tb
  import bae_pkg::*;
  import bae_scenario_pkg::*;
;

  localparam realtime HALF_PERIOD = 7.8125ns;
  localparam logic [6:0] TARGET_ADDRESS = 7'h2A;
  localparam int FCMD_WORD_BITS = 8;
  localparam int FAST_RESET_TO_IDLE = 4;
  localparam int PRELOAD_CYCLE = 3;
  localparam int ASSERT_EDGE = 40;
  localparam int RELEASE_WORDS = 7;
  localparam logic [15:0] LANE_ENABLE_REGISTER = 16'h0013;
  localparam logic [7:0] IDLE_CODE = 8'h5A;
  localparam logic [7:0] RESET_CODE = 8'h81;
  localparam logic [7:0] RESYNC_CODE = 8'h37;
  localparam logic [7:0] FRAME_ZERO_CODE = 8'hEC;

  // Clock and cycle count
  logic clk;
  int   edges = 0;
  logic reset_seen = 1'b0;
  int   first_release;
  int   cycle;

  assign cycle = edges - first_release;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Ports
  logic rst_q = 1'b1;
  logic rst_n;
  logic [LANES-1:0][LANE_WORD_W-1:0] lane_word;
  logic fcmd;
  logic scl;
  logic sda;
  logic sda_oe;
  logic [6:0] i2c_address;
  bae_link_word_t link_word;
  logic link_sof;
  logic link_valid;

  assign rst_n = rst_q;
  assign i2c_address = TARGET_ADDRESS;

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

  // Bus-functional models
  logic [LANES-1:0] frame_end;
  logic [LANES-1:0][31:0] frame_index;
  logic [LANES-1:0] lane_enable = '1;
  logic lanes_changing = 1'b0;
  logic cut_allowed = 1'b0;

  bae_deserializer deserializer (
      .clk_i        (clk),
      .cycle_i      (cycle),
      .lane_word_o  (lane_word),
      .frame_end_o  (frame_end),
      .frame_index_o(frame_index)
  );

  bae_fcmd_source fcmd_source (
      .clk_i (clk),
      .fcmd_o(fcmd)
  );

  bae_i2c_master i2c_master (
      .clk_i          (clk),
      .target_sda_oe_i(sda_oe),
      .scl_o          (scl),
      .sda_o          (sda)
  );

  bae_store_backdoor store_backdoor ();

  bae_upset_injector upset_injector (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .cycles_i(total_cycles)
  );

  bae_link_monitor link_monitor (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cycle_i         (cycle),
      .link_word_i     (link_word),
      .link_sof_i      (link_sof),
      .link_valid_i    (link_valid),
      .sda_oe_i        (sda_oe),
      .frame_end_i     (frame_end),
      .frame_index_i   (frame_index),
      .lane_enable_i   (lane_enable),
      .lanes_changing_i(lanes_changing),
      .cut_allowed_i   (cut_allowed)
  );

  // Scenario
  typedef logic [CHANNELS-1:0][SAMPLE_W-1:0] frame_t;

  scenario_schedule schedule = new('{"flip", "upset"});
  int total_cycles;
  int fcmd_phase;
  int reset_until = 0;
  int lane_enable_writes = 0;
  int lane_enable_applied = 0;
  logic [LANES-1:0] lane_enable_written;
  bit cut_cycle[int];
  string i2c_requests[$];
  string fcmd_requests[$];
  event i2c_request;
  event fcmd_request;
  int trace_file;

  function automatic void read_scenario(input string path);
    int file;
    string line;
    string words[$];
    logic [LANES-1:0] initial_enable = '1;
    frame_t frame;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "scenario: cannot open %s", path);
    fcmd_phase = 0;

    forever begin
      if ($fgets(line, file) == 0) break;
      split(line, words);
      if (words.size() == 0 || schedule.read_item(words)) continue;

      case (words[0])
        "build": check_build(words, LANES == 1);

        "lane": begin
          expect_words(words, 4);
          if (number(words[1]) < 0 || number(words[1]) >= LANES)
            $fatal(1, "scenario: no lane %s", words[1]);
          deserializer.set_delay(number(words[1]), number(words[2]));
          initial_enable[number(words[1])] = number(words[3]) != 0;
        end

        "frame": begin
          expect_words(words, CHANNELS + 1);
          for (int channel = 0; channel < CHANNELS; channel++) begin
            frame[channel] = SAMPLE_W'(hex_number(words[channel+1]));
          end
          deserializer.add_frame(frame);
        end

        "reserved": begin
          expect_words(words, WORDS_PER_FRAME + 1);
          for (int word = 0; word < WORDS_PER_FRAME; word++) begin
            if (hex_number(words[word+1]) > 'hf) $fatal(1, "scenario: reserved value %s", words[word+1]);
            deserializer.set_reserved(word, 4'(hex_number(words[word+1])));
          end
        end

        "fcmd_phase": begin
          expect_words(words, 2);
          fcmd_phase = number(words[1]) % FCMD_WORD_BITS;
        end

        default: $fatal(1, "scenario: unknown item %s", words[0]);
      endcase
    end
    $fclose(file);

    total_cycles = schedule.total_cycles;
    if (total_cycles < 0) $fatal(1, "scenario: no cycles given");
    if (initial_enable != '1) schedule.add_event(0, $sformatf("lane_enable 0x%0h", initial_enable));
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

    // The command source puts its word boundaries at multiples of 8 rising
    // edges, so the length of the first reset sets the scenario's phase.
    first_release = RELEASE_WORDS * FCMD_WORD_BITS - fcmd_phase;

    // The design's assertions hold only once rst_ni has been asserted, so they
    // stay off until then. The checks of constants ran at time 0.
    i2c_master.hold_checks = 1'b1;
    #1ns;
    $assertoff;

    // Bus timing after the master has set its defaults
    i2c_master.set_cycles(schedule.i2c_timing);
  end

  // Count, reset and trace at each edge. The time before the first rising
  // edge is not a cycle, so it is left out of the trace.
  //
  // rst_ni stays high after time zero until the reset synchronizers have
  // released, and only then falls. From a random initial state an internal
  // reset may start low and would then never fall, and the gated flops,
  // whose clocks stay off in reset, would keep their initial values.
  always @(posedge clk) begin
    if (edges > 0) write_trace_line();
    if (cycle == total_cycles - 1) finish_run();
    if (edges + 1 == ASSERT_EDGE && !(dut.cfg_rst_n && dut.core_rst_n)) begin
      $fatal(1, "bae_tb: internal resets still low after %0d edges, so rst_ni has no falling edge",
             ASSERT_EDGE - 1);
    end

    edges <= edges + 1;
    rst_q <= edges + 1 < ASSERT_EDGE || (cycle + 1 >= 0 && cycle + 1 >= reset_until);
    if (!rst_n && !reset_seen) begin
      reset_seen <= 1'b1;
      i2c_master.hold_checks <= 1'b0;
      $asserton;
    end
    cut_allowed <= cut_cycle.exists(cycle + 1);

    // Enable mask as the monitor should assume it
    if (!rst_n) begin
      lane_enable <= '1;
      lane_enable_applied <= lane_enable_writes;
    end else if (lane_enable_applied != lane_enable_writes) begin
      lane_enable <= lane_enable_written;
      lane_enable_applied <= lane_enable_writes;
    end
  end

  // Store contents are deposited mid-cycle, so a flip in cycle n is seen at
  // edge n + 1. Preloads wait until the internal resets have released the
  // store. Every other event is taken half a cycle early, so that the models
  // drive it from the edge that starts its cycle.
  always @(negedge clk) begin
    string text;

    if (rst_n && (cycle == PRELOAD_CYCLE || (reset_until > 0 && cycle == reset_until + PRELOAD_CYCLE))) begin
      apply_preloads();
    end
    while (schedule.next_flip(cycle, text)) run_event(text);
    while (schedule.next_event(cycle + 1, text)) run_event(text);
  end

  task automatic apply_preloads();
    foreach (schedule.preload_bank[i]) begin
      store_backdoor.preload(schedule.preload_bank[i], schedule.preload_item[i],
                             8'(schedule.preload_value[i]));
    end
  endtask

  function automatic logic [7:0] command_code(input string name);
    case (name)
      "RESET": return RESET_CODE;
      "RESYNC": return RESYNC_CODE;
      "FRAME_ZERO": return FRAME_ZERO_CODE;
      "IDLE": return IDLE_CODE;
      default: return 8'(number(name));
    endcase
  endfunction

  task automatic run_event(input string text);
    string words[$];

    split(text, words);
    $display("cycle %0d: %s", (words[0] == "flip" || words[0] == "upset") ? cycle : cycle + 1,
             text);
    case (words[0])
      "lane_delay": begin
        expect_words(words, 3);
        deserializer.set_delay(number(words[1]), number(words[2]));
      end

      "lane_enable", "i2c_write", "i2c_read", "i2c_raw": begin
        i2c_requests.push_back(text);
        ->i2c_request;
      end

      "fcmd", "fcmd_slip": begin
        expect_words(words, 2);
        fcmd_requests.push_back(text);
        ->fcmd_request;
      end

      "reset": begin
        expect_words(words, 2);
        reset_until = cycle + 1 + number(words[1]);
      end

      "flip": begin
        expect_words(words, 5);
        store_backdoor.flip(number(words[1]), number(words[2]), number(words[3]), number(words[4]));
      end

      "upset": upset_injector.request(words);

      default: $fatal(1, "scenario: unknown event %s", words[0]);
    endcase
  endtask

  // Fast commands, one at a time
  initial begin
    string words[$];
    int unsigned last_cycle;

    forever begin
      while (fcmd_requests.size() == 0) @(fcmd_request);
      split(fcmd_requests.pop_front(), words);
      if (words[0] == "fcmd_slip") begin
        fcmd_source.slip(number(words[1]));
      end else begin
        fcmd_source.send_word(command_code(words[1]), last_cycle);
        $display("cycle %0d: fcmd %s last bit", int'(last_cycle) - first_release, words[1]);
        if (command_code(words[1]) == RESET_CODE) begin
          cut_cycle[int'(last_cycle)-first_release+FAST_RESET_TO_IDLE] = 1'b1;
        end
      end
    end
  end

  // I2C transfers, one at a time
  initial begin
    string words[$];
    logic [7:0] data[$];
    logic acks[$];
    string line;

    forever begin
      while (i2c_requests.size() == 0) @(i2c_request);
      split(i2c_requests.pop_front(), words);
      data = {};

      case (words[0])
        "lane_enable": begin
          lanes_changing = 1'b1;
          data.push_back(8'(number(words[1])));
          i2c_master.write_registers(TARGET_ADDRESS, LANE_ENABLE_REGISTER, data, acks);
          lane_enable_written = LANES'(number(words[1]));
          lane_enable_writes++;
          lanes_changing = 1'b0;
        end

        "i2c_write": begin
          for (int i = 2; i < words.size(); i++) data.push_back(8'(hex_number(words[i])));
          i2c_master.write_registers(TARGET_ADDRESS, 16'(number(words[1])), data, acks);
        end

        "i2c_read": begin
          i2c_master.read_registers(TARGET_ADDRESS, 16'(number(words[1])), number(words[2]), data,
                                    acks);
        end

        "i2c_raw": begin
          raw_transfer(words);
          continue;
        end

        default: $fatal(1, "scenario: unknown I2C request %s", words[0]);
      endcase

      line = "";
      foreach (acks[i]) line = {line, acks[i] ? " ack" : " nack"};
      foreach (data[i]) line = {line, $sformatf(" %02h", data[i])};
      $display("cycle %0d: %s 0x%04h done,%s", cycle, words[0],
               (words[0] == "lane_enable") ? LANE_ENABLE_REGISTER : 16'(number(words[1])), line);
    end
  end

  // Tokens of an i2c_raw event: a hexadecimal byte, followed by + when its
  // ninth bit is pulled low, or S for a repeated START
  task automatic raw_transfer(input string words[$]);
    logic [7:0] bytes[$];
    logic pulled[$];
    logic restart[$];
    logic pending_restart = 1'b0;
    string token;

    for (int i = 1; i < words.size(); i++) begin
      token = words[i];
      if (token == "S") begin
        pending_restart = 1'b1;
        continue;
      end
      pulled.push_back(token[token.len()-1] == "+");
      if (pulled[$]) token = token.substr(0, token.len() - 2);
      bytes.push_back(8'(hex_number(token)));
      restart.push_back(pending_restart);
      pending_restart = 1'b0;
    end
    if (bytes.size() == 0) $fatal(1, "scenario: i2c_raw without bytes");
    i2c_master.raw_transfer(bytes, pulled, restart);
    $display("cycle %0d: i2c_raw done", cycle);
  endtask

  // One line per cycle, ports as seen in that cycle
  function automatic void write_trace_line();
    if (cycle < 0) $fwrite(trace_file, "-%0h %h", -cycle, rst_n);
    else $fwrite(trace_file, "%0h %h", cycle, rst_n);
    for (int lane = 0; lane < LANES; lane++) $fwrite(trace_file, " %h", lane_word[lane]);
    $fwrite(trace_file, " %h %h %h %h %h %h %h %h\n", fcmd, scl, sda, i2c_address, link_word,
            link_sof, link_valid, sda_oe);
  endfunction

  function automatic void finish_run();
    int failures;

    $fclose(trace_file);
    failures = link_monitor.report() + int'(i2c_master.errors) + int'(upset_injector.report());
    if (failures != 0) $fatal(1, "bae_tb: %0d failures", failures);
    $display("bae_tb: %0d cycles, no failures", total_cycles);
    $finish;
  endfunction

endmodule
