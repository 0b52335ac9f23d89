// Switching activity window for make power, bound into the top-level bench
module bae_power_window;

  logic  active = 1'b0;
  int    start = -1;
  int    cycles = 0;
  string path;

  initial begin
    active = 1'($value$plusargs("activity=%s", path));
    void'($value$plusargs("activity_start=%d", start));
    void'($value$plusargs("activity_cycles=%d", cycles));
    if (active && (start < 0 || cycles <= 0)) begin
      $fatal(1, "+activity needs +activity_start=CYCLE and +activity_cycles=COUNT");
    end
  end

  // The window opens at the edge that starts cycle start and closes, with
  // the run, at the edge that starts cycle start + cycles
  always @(posedge bae_tb.clk) begin
    if (active && bae_tb.cycle + 1 == start) begin
      $dumpfile(path);
      $dumpvars(0, bae_tb.dut);
    end
    if (active && bae_tb.cycle + 1 == start + cycles) begin
      $dumpflush;
      $display("power window: cycles %0d to %0d", start, start + cycles - 1);
      $finish;
    end
  end

endmodule

bind bae_tb bae_power_window u_power_window ();
