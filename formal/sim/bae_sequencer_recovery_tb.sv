// Random test of sequencer and stage control recovery from scrambled states
module bae_sequencer_recovery_tb;
  import bae_pkg::*;

  localparam int unsigned CYCLES = 8000;
  localparam int unsigned RESTART_MIN = 70;
  localparam int unsigned RESTART_MAX = 200;

  logic                                 clk = 1'b0;
  logic        [LANES-1:0]              lane_enable;
  logic        [LANES-1:0]              lane_locked;
  logic        [LANES-1:0]              lane_early;
  logic        [LANES-1:0][PHASE_W-1:0] lane_word;
  logic                                 frame_zero;
  logic                                 swap_request;
  int unsigned                          restarts;
  int unsigned                          late_recoveries;

  bae_sequencer_recovery u_check (
      .clk_i         (clk),
      .lane_enable_i (lane_enable),
      .lane_locked_i (lane_locked),
      .lane_early_i  (lane_early),
      .lane_word_i   (lane_word),
      .frame_zero_i  (frame_zero),
      .swap_request_i(swap_request)
  );

  always #5 clk = !clk;

  // Every copy of a voted register gets a value of its own
  `define BAE_SCRAMBLE_AT(register) \
    register.g_copy[0].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom}); \
    register.g_copy[1].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom}); \
    register.g_copy[2].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom});
  `define BAE_SCRAMBLE(register) `BAE_SCRAMBLE_AT(u_check.u_dut.register)

  task automatic scramble();
    `BAE_SCRAMBLE(u_state)
    `BAE_SCRAMBLE(u_phase)
    `BAE_SCRAMBLE(u_phase_counted)
    `BAE_SCRAMBLE(u_miss)
    `BAE_SCRAMBLE(u_records)
    `BAE_SCRAMBLE(u_deskew)
    `BAE_SCRAMBLE(u_deskew_previous)
    `BAE_SCRAMBLE(u_drift_seen)
    `BAE_SCRAMBLE(u_zero_pending)
    `BAE_SCRAMBLE(u_rephase)
    `BAE_SCRAMBLE(u_active_bank)
    `BAE_SCRAMBLE(u_swap_pending)
    u_check.slot_q = PHASE_W'($urandom);
    u_check.frame_zero_q = 1'($urandom);

    // Stage controls and the framer's own state
    `BAE_SCRAMBLE_AT(u_check.u_capture.u_word_stage)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_flag_strobe)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_assembly)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_send_strobe)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_pointer)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_sending)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_word)
    `BAE_SCRAMBLE_AT(u_check.u_framer.u_counter)

    // At least one live lane is the latest
    lane_enable = LANES'($urandom);
    lane_locked = LANES'($urandom);
    lane_early = LANES'($urandom);
    lane_enable[0] = 1'b1;
    lane_locked[0] = 1'b1;
    lane_early[0] = 1'b0;
  endtask

  // Recoveries that needed a re-phase in the last possible cycle
  int unsigned since_restart;

  always @(posedge clk) begin
    since_restart <= u_check.restart ? 1 : since_restart + 1;
    if (since_restart == 15 && !u_check.aligned) begin
      late_recoveries++;
    end
  end

  initial begin
    restarts = 0;
    late_recoveries = 0;
    since_restart = 0;
    frame_zero = 1'b0;
    swap_request = 1'b0;
    lane_word = '0;
    u_check.restart = 1'b0;

    for (int cycle = 0; cycle < CYCLES;) begin
      int unsigned gap;

      // The first scramble replaces the power-up state before the first edge
      if (cycle != 0) @(negedge clk);
      scramble();
      u_check.restart = 1'b1;
      restarts++;
      @(negedge clk);
      u_check.restart = 1'b0;

      gap = $urandom_range(RESTART_MAX, RESTART_MIN);
      for (int n = 1; n < gap; n++) begin
        lane_word = $bits(lane_word)'($urandom);
        frame_zero = ($urandom_range(15) == 0);
        swap_request = ($urandom_range(31) == 0);
        @(negedge clk);
      end
      cycle += gap;
    end

    $display("bae_sequencer_recovery_tb: %0d restarts, %0d needing the full bound", restarts,
             late_recoveries);
    if (restarts < CYCLES / RESTART_MAX) begin
      $error("too few restarts");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
