// Triplicated, self-correcting register. Every copy loads d_i each cycle,
// and the owner builds d_i from the voted q_o, so a flipped copy is
// overwritten at the next edge. mismatch_o flags the cycle in which a copy
// disagrees, which is the cycle its correction is clocked in. With
// CLOCK_ON_CHANGE set, each copy sits behind its own clock gate that opens
// only when that copy differs from d_i, which saves clock power in registers
// that hold for long stretches.
module bae_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit CLOCK_ON_CHANGE = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             mismatch_o
);

  logic [WIDTH-1:0] copy_q[3];

  for (genvar c = 0; c < 3; c++) begin : g_copy
    bae_tmr_copy #(
        .WIDTH          (WIDTH),
        .RESET_VALUE    (RESET_VALUE),
        .CLOCK_ON_CHANGE(CLOCK_ON_CHANGE)
    ) u_copy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (d_i),
        .q_o   (copy_q[c])
    );
  end

  // Voter and mismatch
  assign q_o = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[2] & copy_q[0]);
  assign mismatch_o = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

endmodule
