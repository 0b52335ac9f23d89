// Clock gate wrapper: the IHP latch-based gate cell, or its model in simulation.
// The flops behind a gate are cleared by their asynchronous reset alone, so a
// simulation from a random initial state must give that reset a falling edge.
module bae_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    output logic gclk_o
);

`ifdef BAE_IHP
  sg13g2_lgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(enable_i),
      .GCLK(gclk_o)
  );
`else
  logic enable_latched;

  // Transparent while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i;
    end
  end

  assign gclk_o = clk_i & enable_latched;
`endif

endmodule
