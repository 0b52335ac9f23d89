// Voted register against a plain reference register
module bae_tmr_reg_check #(
    parameter int unsigned WIDTH = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b1010
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i
);

  logic [WIDTH-1:0] voted;
  logic             mismatch;
  logic [WIDTH-1:0] reference_q;

  bae_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (d_i),
      .q_o       (voted),
      .mismatch_o(mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= RESET_VALUE;
    end else begin
      reference_q <= d_i;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    a_voted_equals_reference : assert (voted == reference_q);
  end
`else
  a_voted_equals_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> voted == reference_q);
`endif

endmodule
