// Random test of the decision latency on the classifier top level
module bae_classifier_latency_tb;

  localparam int unsigned CYCLES = 6000;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b1;
  bae_pkg::bae_link_word_t link_word;
  logic                    link_sof;
  logic                    link_valid;
  int unsigned             decisions;
  int unsigned             good_decisions;
  int unsigned             resets;

  bae_link_source u_source (
      .clk_i       (clk),
      .link_word_o (link_word),
      .link_sof_o  (link_sof),
      .link_valid_o(link_valid)
  );

  bae_classifier_latency u_check (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_word_i  (link_word),
      .link_sof_i   (link_sof),
      .link_valid_i (link_valid),
      .scl_i        (1'b1),
      .sda_i        (1'b1),
      .i2c_address_i(7'h3A)
  );

  always #5 clk = !clk;

  always @(posedge clk) begin
    if (u_check.decision.valid) begin
      decisions++;
      if (!u_check.decision.error) begin
        good_decisions++;
      end
    end
  end

  initial begin
    decisions = 0;
    good_decisions = 0;
    resets = 0;

    // Reset from power-up, with the assertions off until it has been asserted
    $assertoff;
    #1;
    rst_n = 1'b0;
    repeat (2 * bae_classifier_pkg::START_TO_DECISION) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    $asserton;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(299) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end
    end

    $display("bae_classifier_latency_tb: %0d cycles, %0d decisions, %0d without error, %0d resets",
             CYCLES, decisions, good_decisions, resets);
    if (decisions < CYCLES / 20 || good_decisions < CYCLES / 50 || resets < 5) begin
      $error("too few decisions or resets");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
