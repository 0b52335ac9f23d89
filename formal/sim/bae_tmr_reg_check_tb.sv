// Random test of the voted-register check, one copy upset in every cycle
module bae_tmr_reg_check_tb;

  localparam int unsigned WIDTH = 4;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned COPY_CYCLES = 1000;
  localparam int unsigned POWER_UP_CYCLES = 4;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b1;
  logic                    powering_up = 1'b1;
  logic        [WIDTH-1:0] d;
  int unsigned             upset_copy;
  int unsigned             upsets;

  bae_tmr_reg_check #(
      .WIDTH(WIDTH)
  ) u_check (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d)
  );

  always #5 clk = !clk;

  // Upset after every edge, so the voter sees a wrong copy at the next one
  always @(negedge clk) begin
    if (rst_n && !powering_up) begin
      case (upset_copy)
        0: u_check.u_dut.g_copy[0].u_copy.q_q = WIDTH'($urandom);
        1: u_check.u_dut.g_copy[1].u_copy.q_q = WIDTH'($urandom);
        default: u_check.u_dut.g_copy[2].u_copy.q_q = WIDTH'($urandom);
      endcase
      upsets++;
    end
  end

  initial begin
    // Power-up from a random state with rst_n high. It falls only after a few
    // cycles, so that the register sees a falling reset edge.
    upset_copy = 0;
    upsets = 0;
    d = '0;
    $assertoff(0, u_check);
    repeat (POWER_UP_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b0;
    powering_up = 1'b0;
    #1 $asserton(0, u_check);

    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      d = WIDTH'($urandom);
      rst_n = ($urandom_range(99) != 0);
      upset_copy = (cycle / COPY_CYCLES) % 3;
    end

    $display("bae_tmr_reg_check_tb: %0d cycles, %0d upsets", CYCLES, upsets);
    $display("PASS");
    $finish;
  end

endmodule
