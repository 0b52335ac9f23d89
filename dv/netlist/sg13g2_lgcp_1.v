// IHP clock gate cell for the Verilator netlist build. The Liberty file gives
// it as a statetable, which Yosys's read_liberty skips, so the latch and the
// AND gate of that table are written out here.
module sg13g2_lgcp_1 (
    input  CLK,
    input  GATE,
    output GCLK
);

  reg int_gate;

  always @(*) begin
    if (!CLK) int_gate = GATE;
  end

  assign GCLK = CLK & int_gate;

endmodule
