// Fast-command decoder unit testbench
module bae_fcmd_tb;
  import bae_pkg::*;

  localparam int unsigned WORD_BITS = 8;
  localparam int unsigned SOURCE_PHASE = 3;
  localparam int unsigned MIN_DISTANCE = 5;
  localparam int unsigned RESET_LEAD = FCMD_EFFECT_DELAY - 1;
  localparam int unsigned RESET_RELEASE_LAG = 2;

  // Cycles the lock state may take to follow the word that changes it
  localparam int unsigned LOCK_LATENCY = 4;

  // rst_n stays high after power-up until both reset synchronizers have
  // released, which a random fast RESET count can delay by up to 17 cycles
  localparam int unsigned POWER_UP_CYCLES = 4;
  localparam int unsigned POWER_UP_LIMIT = 40;

  localparam logic [WORD_BITS-1:0] CODES[4] = '{
      FCMD_IDLE,
      FCMD_RESET,
      FCMD_RESYNC,
      FCMD_FRAME_ZERO
  };
  localparam logic [WORD_BITS-1:0] COMMANDS[3] = '{FCMD_RESET, FCMD_RESYNC, FCMD_FRAME_ZERO};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic fcmd_line;
  logic cfg_rst_n;
  logic core_rst_n;
  bae_fcmd_t fcmd;
  bae_fcmd_t fcmd_next;
  logic locked;
  logic invalid;
  logic upset;

  int unsigned cycle = 0;
  int unsigned source_phase = SOURCE_PHASE;
  int unsigned idle_from = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Source, resets and decoder
  bae_fcmd_source #(
      .WORD_PHASE(SOURCE_PHASE)
  ) u_source (
      .clk_i (clk),
      .fcmd_o(fcmd_line)
  );

  bae_reset_sync u_cfg_reset (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(1'b0),
      .rst_no (cfg_rst_n)
  );

  bae_reset_sync u_core_reset (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(fcmd.reset),
      .rst_no (core_rst_n)
  );

  bae_fcmd_decoder u_fcmd_decoder (
      .clk_i      (clk),
      .rst_ni     (cfg_rst_n),
      .fcmd_i     (fcmd_line),
      .fcmd_o     (fcmd),
      .fcmd_next_o(fcmd_next),
      .locked_o   (locked),
      .invalid_o  (invalid),
      .upset_o    (upset)
  );

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int unsigned distance(input logic [WORD_BITS-1:0] a,
                                           input logic [WORD_BITS-1:0] b);
    return $countones(a ^ b);
  endfunction

  // Code set
  // The clocked-on-change copies take their reset value only from the falling
  // edge of the reset, so every copy is checked right after the first one
  task automatic check_reset_values();
    check(u_fcmd_decoder.u_hold.g_copy[0].u_copy.q_q === '0 &&
          u_fcmd_decoder.u_hold.g_copy[1].u_copy.q_q === '0 &&
          u_fcmd_decoder.u_hold.g_copy[2].u_copy.q_q === '0 &&
          u_fcmd_decoder.u_command.g_copy[0].u_copy.q_q === '0 &&
          u_fcmd_decoder.u_command.g_copy[1].u_copy.q_q === '0 &&
          u_fcmd_decoder.u_command.g_copy[2].u_copy.q_q === '0,
          "held registers not 0 after reset");
    check(upset === 1'b0 && locked === 1'b0 && fcmd === '0 && invalid === 1'b0,
          "outputs not at their reset values after reset");
  endtask

  task automatic check_codes();
    logic [2*WORD_BITS-1:0] pair;
    logic [WORD_BITS-1:0] window;
    int unsigned windows;
    int unsigned apart;
    bit clear;

    for (int a = 0; a < 4; a++) begin
      for (int b = a + 1; b < 4; b++) begin
        apart = distance(CODES[a], CODES[b]);
        check(apart >= MIN_DISTANCE, $sformatf(
              "codes 0x%02x and 0x%02x are %0d bits apart", CODES[a], CODES[b], apart));
      end
    end

    windows = 0;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        pair = {CODES[a], CODES[b]};
        for (int offset = 1; offset < WORD_BITS; offset++) begin
          window = pair[2*WORD_BITS-1-offset-:WORD_BITS];
          clear  = window != FCMD_IDLE;
          foreach (COMMANDS[c]) begin
            clear &= distance(window, COMMANDS[c]) > 1;
          end
          check(clear, $sformatf(
                "0x%02x 0x%02x at offset %0d reads 0x%02x", CODES[a], CODES[b], offset, window));
          windows++;
        end
      end
    end
    check(windows == 4 * 4 * (WORD_BITS - 1), $sformatf("%0d windows checked", windows));
  endtask

  // Expected effects by cycle
  bit expect_resync[int unsigned];
  bit expect_frame_zero[int unsigned];
  bit expect_fcmd_reset[int unsigned];
  bit expect_core_reset[int unsigned];
  int unsigned invalid_seen = 0;
  int unsigned invalid_expected = 0;
  logic locked_before = 1'b0;
  int unsigned lock_change_cycle = 0;
  bit checking = 1'b0;
  bae_fcmd_t fcmd_next_before = '0;
  logic cfg_rst_n_before = 1'b0;

  always @(negedge clk) begin
    if (checking && cfg_rst_n) begin
      if (cfg_rst_n_before && (fcmd.resync != fcmd_next_before.resync ||
                               fcmd.frame_zero != fcmd_next_before.frame_zero)) begin
        check(0, "effects differ from the next effects of the cycle before");
      end
      if (fcmd.resync != expect_resync.exists(cycle)) begin
        check(0, $sformatf("resync is %0b", fcmd.resync));
      end
      if (fcmd.frame_zero != expect_frame_zero.exists(cycle)) begin
        check(0, $sformatf("frame_zero is %0b", fcmd.frame_zero));
      end
      if (fcmd.reset != expect_fcmd_reset.exists(cycle)) begin
        check(0, $sformatf("fcmd reset is %0b", fcmd.reset));
      end
      if (!core_rst_n != expect_core_reset.exists(cycle)) begin
        check(0, $sformatf("core reset is %0b", !core_rst_n));
      end
      if (invalid) begin
        invalid_seen++;
      end
      if (locked != locked_before) begin
        lock_change_cycle = cycle;
      end
      locked_before = locked;
    end
    fcmd_next_before = fcmd_next;
    cfg_rst_n_before = cfg_rst_n;
  end

  // Send with expected effect
  task automatic send(input logic [WORD_BITS-1:0] word, input bit acts,
                      output int unsigned last_cycle);
    u_source.send_word(word, last_cycle);
    if (word != FCMD_IDLE) begin
      idle_from = last_cycle + 1;
    end
    if (!acts) begin
      return;
    end
    case (word)
      FCMD_IDLE: ;
      FCMD_RESYNC: expect_resync[last_cycle+FCMD_EFFECT_DELAY] = 1'b1;
      FCMD_FRAME_ZERO: expect_frame_zero[last_cycle+FCMD_EFFECT_DELAY] = 1'b1;
      FCMD_RESET: begin
        for (int unsigned c = 0; c < FAST_RESET_CYCLES - 1; c++) begin
          expect_fcmd_reset[last_cycle+RESET_LEAD+c] = 1'b1;
        end
        for (int unsigned c = 0; c < FAST_RESET_CYCLES; c++) begin
          expect_core_reset[last_cycle+FCMD_EFFECT_DELAY+c] = 1'b1;
        end
      end
      default: invalid_expected++;
    endcase
  endtask

  function automatic logic [WORD_BITS-1:0] invalid_word();
    logic [WORD_BITS-1:0] word;
    bit code;
    do begin
      word = WORD_BITS'($urandom);
      code = 1'b0;
      foreach (CODES[c]) begin
        code |= word == CODES[c];
      end
    end while (code);
    return word;
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Lock change after a word
  task automatic check_lock_change(input logic expected, input int unsigned last_cycle,
                                   input string when);
    wait_cycles(LOCK_LATENCY + 1);
    check(
        locked == expected && lock_change_cycle > last_cycle &&
              lock_change_cycle <= last_cycle + LOCK_LATENCY,
        $sformatf(
        "%s: locked %0b from cycle %0d, word ended in cycle %0d",
        when,
        locked,
        lock_change_cycle,
        last_cycle
        ));
  endtask

  task automatic check_invalid_count(input string when);
    wait_cycles(LOCK_LATENCY);
    check(invalid_seen == invalid_expected, $sformatf(
          "%s: %0d invalid words flagged, %0d expected", when, invalid_seen, invalid_expected));
  endtask

  task automatic slip_line(input int unsigned bits);
    u_source.slip(bits);
    source_phase = (source_phase + bits) % WORD_BITS;
  endtask

  // Lock on four IDLE words. The source fills every gap between sent words
  // with IDLE, so we count from the end of the last other word.
  task automatic lock_up(input string when);
    int unsigned first_start;
    int unsigned fourth_end;
    int unsigned last_cycle;

    first_start = idle_from + (source_phase + WORD_BITS - idle_from % WORD_BITS) % WORD_BITS;
    fourth_end  = first_start + FCMD_LOCK_WORDS * WORD_BITS - 1;
    do begin
      send(FCMD_IDLE, 1'b0, last_cycle);
    end while (last_cycle < fourth_end);
    check_lock_change(1'b1, fourth_end, when);
  endtask

  // Commands alone and back to back
  task automatic run_commands();
    int unsigned last_cycle;

    foreach (COMMANDS[c]) begin
      send(COMMANDS[c], 1'b1, last_cycle);
      repeat (3) send(FCMD_IDLE, 1'b0, last_cycle);
    end

    foreach (COMMANDS[c]) begin
      send(COMMANDS[c], 1'b1, last_cycle);
    end
    send(FCMD_RESET, 1'b1, last_cycle);
    send(FCMD_RESET, 1'b1, last_cycle);
    send(FCMD_FRAME_ZERO, 1'b1, last_cycle);
    send(FCMD_RESYNC, 1'b1, last_cycle);
    repeat (3) send(FCMD_IDLE, 1'b0, last_cycle);
    check(locked, "locked after the commands");
  endtask

  // Invalid runs and loss of lock
  task automatic run_invalid();
    int unsigned last_cycle;
    int unsigned start_cycle;

    start_cycle = cycle;
    repeat (3) send(invalid_word(), 1'b1, last_cycle);
    send(FCMD_IDLE, 1'b1, last_cycle);
    repeat (FCMD_UNLOCK_WORDS - 1) send(invalid_word(), 1'b1, last_cycle);
    send(FCMD_RESYNC, 1'b1, last_cycle);
    repeat (FCMD_UNLOCK_WORDS - 1) send(invalid_word(), 1'b1, last_cycle);
    send(FCMD_IDLE, 1'b1, last_cycle);
    repeat (3) send(FCMD_IDLE, 1'b1, last_cycle);
    check(locked && lock_change_cycle < start_cycle, "locked through runs of seven invalid words");
    check_invalid_count("short runs");

    repeat (FCMD_UNLOCK_WORDS) send(invalid_word(), 1'b1, last_cycle);
    check_lock_change(1'b0, last_cycle, "eight invalid words");
    check_invalid_count("lock lost");

    foreach (COMMANDS[c]) begin
      send(COMMANDS[c], 1'b0, last_cycle);
      send(invalid_word(), 1'b0, last_cycle);
    end
    check_invalid_count("unlocked");
    check(!locked, "unlocked after commands and invalid words");
  endtask

  // Slip during commands
  task automatic run_slip(input int unsigned bits);
    int unsigned last_cycle;
    string when;

    when = $sformatf("slip by %0d", bits);
    send(COMMANDS[bits%3], 1'b1, last_cycle);
    slip_line(bits);

    for (int w = 0; w < FCMD_UNLOCK_WORDS; w++) begin
      invalid_expected++;
      send(COMMANDS[w%3], 1'b0, last_cycle);
    end

    // The eighth word at the old phase ended bits cycles ago
    check_lock_change(1'b0, last_cycle - bits, when);
    check_invalid_count(when);

    foreach (COMMANDS[c]) begin
      send(COMMANDS[c], 1'b0, last_cycle);
    end
    lock_up({"relock after ", when});

    foreach (COMMANDS[c]) begin
      send(COMMANDS[c], 1'b1, last_cycle);
    end
    repeat (3) send(FCMD_IDLE, 1'b0, last_cycle);
    check_invalid_count({"commands after ", when});
  endtask

  // Upset in the shift register
  task automatic run_upset();
    int unsigned last_cycle;
    logic [WORD_BITS-1:0] flipped;

    send(FCMD_RESYNC, 1'b1, last_cycle);
    repeat (2) @(posedge clk);
    #1;
    flipped = u_fcmd_decoder.u_shift.g_copy[1].u_copy.q_q ^ WORD_BITS'(8'h10);
    force u_fcmd_decoder.u_shift.g_copy[1].u_copy.q_q = flipped;
    #1;
    release u_fcmd_decoder.u_shift.g_copy[1].u_copy.q_q;
    @(negedge clk);
    check(upset, "upset flagged");
    @(negedge clk);
    check(!upset, "upset corrected");

    repeat (3) send(FCMD_IDLE, 1'b0, last_cycle);
    check(locked, "locked after the upset");
  endtask

  initial begin
    check_codes();

    // Power-up from a random state, then a reset with a falling edge on
    // both internal resets
    $assertoff(0, u_fcmd_decoder);
    wait_cycles(POWER_UP_CYCLES);
    for (int unsigned c = POWER_UP_CYCLES; !(cfg_rst_n && core_rst_n); c++) begin
      if (c == POWER_UP_LIMIT) $fatal(1, "reset synchronizers still held after power-up");
      wait_cycles(1);
    end
    rst_n = 1'b0;
    #1 $asserton(0, u_fcmd_decoder);
    checking = 1'b1;

    // rst_n high in cycle R, first bit sampled from cycle R + 2
    wait_cycles(4);
    rst_n = 1'b1;
    idle_from = cycle + RESET_RELEASE_LAG;
    check_reset_values();
    lock_up("lock after reset");

    run_commands();
    run_invalid();
    lock_up("relock");
    run_commands();

    for (int unsigned bits = 1; bits < WORD_BITS; bits++) begin
      run_slip(bits);
    end

    run_upset();

    wait_cycles(2 * FAST_RESET_CYCLES);
    check(invalid_seen == invalid_expected, "invalid words counted");
    $display("fcmd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fast-command decoder test failed");
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "timeout");
  end

endmodule
