// Unit testbench of the triplicated register, plain and clocked on change
module bae_tmr_reg_tb;

  localparam int unsigned WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET_VALUE = 8'hA5;
  localparam int unsigned COPIES = 3;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned FAULT_SPACING = 4;
  localparam int unsigned HALF_PERIOD = 5;

  // Each kind of fault that the gated register must survive
  typedef enum int unsigned {
    FAULT_FLIP_LOW,
    FAULT_FLIP_HIGH,
    FAULT_EXTRA_EDGE,
    FAULT_MISSED_EDGE,
    FAULT_KINDS
  } fault_e;

  logic             clk = 1'b0;
  logic             rst_n = 1'b1;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] gated_q;
  logic [WIDTH-1:0] plain_q;
  logic             gated_mismatch;
  logic             plain_mismatch;
  logic [WIDTH-1:0] reference_q;

  always #(HALF_PERIOD) clk = !clk;

  bae_tmr_reg #(
      .WIDTH          (WIDTH),
      .RESET_VALUE    (RESET_VALUE),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_gated (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (d),
      .q_o       (gated_q),
      .mismatch_o(gated_mismatch)
  );

  bae_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_plain (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (d),
      .q_o       (plain_q),
      .mismatch_o(plain_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= RESET_VALUE;
    end else begin
      reference_q <= d;
    end
  end

  // Copy access by index
  function automatic logic [WIDTH-1:0] copy_value(input int unsigned copy);
    case (copy)
      0:       return u_gated.g_copy[0].u_copy.q_q;
      1:       return u_gated.g_copy[1].u_copy.q_q;
      default: return u_gated.g_copy[2].u_copy.q_q;
    endcase
  endfunction

  task automatic flip_copy(input int unsigned copy, input int unsigned position);
    case (copy)
      0:       u_gated.g_copy[0].u_copy.q_q[position] ^= 1'b1;
      1:       u_gated.g_copy[1].u_copy.q_q[position] ^= 1'b1;
      default: u_gated.g_copy[2].u_copy.q_q[position] ^= 1'b1;
    endcase
  endtask

  // A latch upset while the clock is high gives the copy an extra edge at once
  task automatic set_latch(input int unsigned copy);
    case (copy)
      0:       force u_gated.g_copy[0].u_copy.g_gated.u_gate.enable_latched = 1'b1;
      1:       force u_gated.g_copy[1].u_copy.g_gated.u_gate.enable_latched = 1'b1;
      default: force u_gated.g_copy[2].u_copy.g_gated.u_gate.enable_latched = 1'b1;
    endcase
  endtask

  task automatic release_latch(input int unsigned copy);
    case (copy)
      0:       release u_gated.g_copy[0].u_copy.g_gated.u_gate.enable_latched;
      1:       release u_gated.g_copy[1].u_copy.g_gated.u_gate.enable_latched;
      default: release u_gated.g_copy[2].u_copy.g_gated.u_gate.enable_latched;
    endcase
  endtask

  task automatic hold_enable_low(input int unsigned copy);
    case (copy)
      0:       force u_gated.g_copy[0].u_copy.g_gated.change = 1'b0;
      1:       force u_gated.g_copy[1].u_copy.g_gated.change = 1'b0;
      default: force u_gated.g_copy[2].u_copy.g_gated.change = 1'b0;
    endcase
  endtask

  task automatic release_enable(input int unsigned copy);
    case (copy)
      0:       release u_gated.g_copy[0].u_copy.g_gated.change;
      1:       release u_gated.g_copy[1].u_copy.g_gated.change;
      default: release u_gated.g_copy[2].u_copy.g_gated.change;
    endcase
  endtask

  // Checks
  int unsigned failures = 0;
  int unsigned faults[FAULT_KINDS];
  int unsigned mismatch_cycles = 0;
  int unsigned gated_edges = 0;
  int unsigned cycles = 0;

  function automatic void fail(input string message);
    failures++;
    $error("cycle %0d: %s", cycles, message);
  endfunction

  always @(posedge u_gated.g_copy[0].u_copy.g_gated.copy_clock) gated_edges++;

  // Voted outputs against the reference, and the mismatch flag against the
  // copies, so that every cycle in which a copy disagrees is counted
  task automatic check_cycle(input string name);
    logic disagree;
    disagree = 1'b0;
    for (int unsigned c = 0; c < COPIES; c++) disagree |= copy_value(c) != reference_q;
    if (gated_q !== reference_q) fail($sformatf("%s: voted %h, expected %h", name, gated_q, reference_q));
    if (plain_q !== reference_q) fail($sformatf("%s: plain %h, expected %h", name, plain_q, reference_q));
    if (plain_mismatch !== 1'b0) fail($sformatf("%s: plain register flags a mismatch", name));
    if (gated_mismatch !== disagree) begin
      fail($sformatf("%s: mismatch %b with copies %h %h %h", name, gated_mismatch, copy_value(0),
                     copy_value(1), copy_value(2)));
    end
    if (gated_mismatch) mismatch_cycles++;
  endtask

  task automatic check_copies(input logic [WIDTH-1:0] value, input string name);
    for (int unsigned c = 0; c < COPIES; c++) begin
      if (copy_value(c) !== value) begin
        fail($sformatf("%s: copy %0d holds %h, expected %h", name, c, copy_value(c), value));
      end
    end
  endtask

  // One cycle, entered half a unit after a rising edge with the copies
  // settled, with at most one fault in one copy. The next value is built from
  // the voted output, as an owner builds it, with a write in about a quarter
  // of the cycles and always at a missed edge.
  int stale_copy = -1;
  logic [WIDTH-1:0] stale_value;

  task automatic run_cycle(input logic inject, input fault_e kind, input int unsigned copy);
    logic [WIDTH-1:0] proper;

    // A copy is corrected at the first edge after its fault
    for (int unsigned c = 0; c < COPIES; c++) begin
      if (c == stale_copy) begin
        if (copy_value(c) !== stale_value) fail("missed edge: copy was clocked");
      end else if (copy_value(c) !== reference_q) begin
        fail($sformatf("copy %0d holds %h after its edge, expected %h", c, copy_value(c), reference_q));
      end
    end
    stale_copy = -1;

    #0.5;
    if (inject && kind == FAULT_MISSED_EDGE) begin
      d = gated_q ^ WIDTH'($urandom_range(1, (1 << WIDTH) - 1));
    end else begin
      d = ($urandom_range(3) == 0) ? WIDTH'($urandom) : gated_q;
    end

    // High phase: a flip, or an extra edge while d_i is changing
    #1;
    if (inject && kind == FAULT_FLIP_HIGH) flip_copy(copy, $urandom_range(WIDTH - 1));
    if (inject && kind == FAULT_EXTRA_EDGE) begin
      proper = d;
      d = WIDTH'($urandom);
      set_latch(copy);
      #1 release_latch(copy);
      d = proper;
    end
    #1 check_cycle("high phase");

    // Low phase: a flip, or the enable held low over the coming edge
    @(negedge clk);
    #1 check_cycle("low phase");
    if (inject && kind == FAULT_FLIP_LOW) flip_copy(copy, $urandom_range(WIDTH - 1));
    if (inject && kind == FAULT_MISSED_EDGE) begin
      hold_enable_low(copy);
      stale_copy = int'(copy);
      stale_value = copy_value(copy);
    end
    #1 check_cycle("low phase, after the fault");

    @(posedge clk);
    #0.5;
    if (inject && kind == FAULT_MISSED_EDGE) release_enable(copy);
    if (inject) faults[kind]++;
    cycles++;
  endtask

  initial begin
    d = RESET_VALUE;
    void'($urandom(32'h7e6_0001));

    // The reset falls after time zero, so the gated copies leave their random
    // initial state although their gates are closed
    #(HALF_PERIOD / 2) rst_n = 1'b0;
    repeat (2) @(posedge clk);
    check_copies(RESET_VALUE, "in reset");
    #1 rst_n = 1'b1;
    @(posedge clk);
    #0.5 check_copies(RESET_VALUE, "after reset");
    if (gated_mismatch !== 1'b0) fail("mismatch after reset");

    // Random traffic with one fault every few cycles
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      logic   inject;
      fault_e kind;
      int unsigned copy;
      inject = (i % FAULT_SPACING) == 0 && i > 0;
      kind = fault_e'($urandom_range(FAULT_KINDS - 1));
      copy = $urandom_range(COPIES - 1);
      run_cycle(inject, kind, copy);
    end

    // Reset with the gates closed, mid-traffic
    #1 rst_n = 1'b0;
    #1 check_copies(RESET_VALUE, "reset mid-traffic");
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    #1 check_copies(RESET_VALUE, "after the second reset");

    for (int k = 0; k < FAULT_KINDS; k++) begin
      if (faults[k] == 0) fail($sformatf("no fault of kind %0d", k));
    end
    if (gated_edges >= cycles / 2) fail($sformatf("copy 0 clocked %0d times in %0d cycles", gated_edges, cycles));
    if (failures != 0) $fatal(1, "bae_tmr_reg_tb: %0d failures", failures);
    $display("PASS bae_tmr_reg_tb (%0d cycles, %0d mismatch cycles, %0d edges of copy 0, faults %p)", cycles,
             mismatch_cycles, gated_edges, faults);
    $finish;
  end

endmodule
