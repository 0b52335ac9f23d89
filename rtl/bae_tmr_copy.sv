// One copy of a triplicated register, kept as its own hierarchy
(* keep_hierarchy *)
module bae_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit CLOCK_ON_CHANGE = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* keep *) logic [WIDTH-1:0] q_q;

  if (CLOCK_ON_CHANGE) begin : g_gated
    logic change;
    logic copy_clock;

    // The enable compares this copy alone and has no reset term. A shared
    // gate or comparator would be a single point of failure for all three
    // copies, and the reset clears the flops whatever the gate does.
    assign change = q_q != d_i;

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(change),
        .gclk_o  (copy_clock)
    );

    always_ff @(posedge copy_clock or negedge rst_ni) begin
      if (!rst_ni) begin
        q_q <= RESET_VALUE;
      end else begin
        q_q <= d_i;
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        q_q <= RESET_VALUE;
      end else begin
        q_q <= d_i;
      end
    end
  end

  assign q_o = q_q;

endmodule
