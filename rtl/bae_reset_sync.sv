// Triplicated reset synchronizer. rst_ni asserts the output at once and
// clear_i asserts it at the next edge; release takes two edges after both
// are inactive. Each copy is two flops of its own, and the copies are
// voted by a hazard-free cell because the vote drives asynchronous resets.
module bae_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    output logic rst_no
);

  logic [2:0] stage1_q;
  logic [2:0] stage2_q;

  for (genvar c = 0; c < 3; c++) begin : g_copy
    bae_tmr_copy #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_stage1 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (!clear_i),
        .q_o   (stage1_q[c])
    );

    bae_tmr_copy #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_stage2 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (stage1_q[c] && !clear_i),
        .q_o   (stage2_q[c])
    );
  end

  bae_vote_cell u_vote (
      .a_i(stage2_q[0]),
      .b_i(stage2_q[1]),
      .c_i(stage2_q[2]),
      .y_o(rst_no)
  );

endmodule
