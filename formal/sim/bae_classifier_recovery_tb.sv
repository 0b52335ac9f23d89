// Random test of receiver and sequencer recovery from scrambled states
module bae_classifier_recovery_tb;

  localparam int unsigned CYCLES = 8000;
  localparam int unsigned RESTART_MIN = 40;
  localparam int unsigned RESTART_MAX = 160;

  logic                    clk = 1'b0;
  bae_pkg::bae_link_word_t link_word;
  logic                    link_sof;
  logic                    link_valid;
  int unsigned             restarts;
  int unsigned             old_decisions;
  int unsigned             decisions;

  bae_link_source u_source (
      .clk_i       (clk),
      .link_word_o (link_word),
      .link_sof_o  (link_sof),
      .link_valid_o(link_valid)
  );

  bae_classifier_recovery u_check (
      .clk_i       (clk),
      .link_word_i (link_word),
      .link_sof_i  (link_sof),
      .link_valid_i(link_valid)
  );

  always #5 clk = !clk;

  // Every copy of a voted register gets a value of its own, and the reference
  // copies take their reset value
  `define BAE_SCRAMBLE(register) \
    register.g_copy[0].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom}); \
    register.g_copy[1].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom}); \
    register.g_copy[2].u_copy.q_q = $bits(register.q_o)'({$urandom, $urandom});
  `define BAE_CLEAR(register) \
    register.g_copy[0].u_copy.q_q = '0; \
    register.g_copy[1].u_copy.q_q = '0; \
    register.g_copy[2].u_copy.q_q = '0;

  task automatic restart();
    `BAE_SCRAMBLE(u_check.u_receiver.u_control)
    `BAE_SCRAMBLE(u_check.u_receiver.u_frame)
    `BAE_SCRAMBLE(u_check.u_sequencer.u_state)
    `BAE_SCRAMBLE(u_check.u_sequencer.u_fields)
    `BAE_SCRAMBLE(u_check.u_sequencer.u_far)
    u_check.u_receiver.crc_q = 8'($urandom);
    `BAE_CLEAR(u_check.u_reference_receiver.u_control)
    `BAE_CLEAR(u_check.u_reference_receiver.u_frame)
    `BAE_CLEAR(u_check.u_reference_sequencer.u_state)
    `BAE_CLEAR(u_check.u_reference_sequencer.u_fields)
    `BAE_CLEAR(u_check.u_reference_sequencer.u_far)
  endtask

  always @(posedge clk) begin
    if (u_check.token.valid) begin
      decisions++;
      if (!u_check.reference_token.valid) begin
        old_decisions++;
      end
    end
  end

  initial begin
    restarts = 0;
    old_decisions = 0;
    decisions = 0;
    u_check.restart = 1'b0;

    for (int cycle = 0; cycle < CYCLES;) begin
      int unsigned gap;

      // The first restart replaces the power-up state before the first edge
      if (cycle != 0) @(negedge clk);
      restart();
      u_check.restart = 1'b1;
      restarts++;
      @(negedge clk);
      u_check.restart = 1'b0;

      gap = $urandom_range(RESTART_MAX, RESTART_MIN);
      repeat (gap - 1) @(negedge clk);
      cycle += gap;
    end

    $display("bae_classifier_recovery_tb: %0d restarts, %0d decisions, %0d of them from a scrambled state",
             restarts, decisions, old_decisions);
    if (restarts < CYCLES / RESTART_MAX || old_decisions < restarts / 4 || decisions < CYCLES / 20) begin
      $error("too few restarts or decisions");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
