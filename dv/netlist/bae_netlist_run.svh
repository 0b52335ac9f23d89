// Activity window and mid-cycle trace of the Icarus netlist benches

integer vcd_start = -1;
integer vcd_cycles = 0;
string  vcd_path;

// The window must end within the scenario's cycles
task automatic read_dump_window();
  if ($value$plusargs("vcd=%s", vcd_path)) begin
    void'($value$plusargs("vcd_start=%d", vcd_start));
    void'($value$plusargs("vcd_cycles=%d", vcd_cycles));
    if (vcd_start < 0 || vcd_cycles <= 0) begin
      $fatal(1, "+vcd needs +vcd_start=CYCLE and +vcd_cycles=COUNT");
    end
  end
  if (vcd_start >= 0 && vcd_start + vcd_cycles > total_cycles)
    $fatal(1, "dump window ends after the last cycle %0d", total_cycles - 1);
endtask

// Activity window, from the edge that starts cycle vcd_start
always @(posedge clk) begin
  if (vcd_start >= 0 && cycle + 1 == vcd_start) begin
    $dumpfile(vcd_path);
    dump_activity;
  end
  if (vcd_start >= 0 && cycle + 1 == vcd_start + vcd_cycles) $dumpoff;
end

// Preload once the store has left reset, and the trace line of every
// cycle, taken in the middle of the cycle when the netlist has settled
always @(negedge clk) begin
  if (rst_n && cycle == PRELOAD_CYCLE) preload_all();
  if (edges > 0) begin
    check_outputs();
    write_trace_line();
    if (cycle == total_cycles - 1) finish_run();
  end
end
