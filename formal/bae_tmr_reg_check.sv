// Voted register against a plain reference register, and one gated copy
// against a plain one
module bae_tmr_reg_check #(
    parameter int unsigned WIDTH = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b1010,
    parameter bit CLOCK_ON_CHANGE = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i
);

  logic [WIDTH-1:0] voted;
  logic             mismatch;
  logic [WIDTH-1:0] reference_q;

  bae_tmr_reg #(
      .WIDTH          (WIDTH),
      .RESET_VALUE    (RESET_VALUE),
      .CLOCK_ON_CHANGE(CLOCK_ON_CHANGE)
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

  // Single copies, the free one never reset and so starting anywhere
  logic [WIDTH-1:0] gated_q;
  logic [WIDTH-1:0] plain_q;
  logic [WIDTH-1:0] free_q;

  bae_tmr_copy #(
      .WIDTH          (WIDTH),
      .RESET_VALUE    (RESET_VALUE),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_gated_copy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (gated_q)
  );

  bae_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_plain_copy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (plain_q)
  );

  bae_tmr_copy #(
      .WIDTH          (WIDTH),
      .RESET_VALUE    (RESET_VALUE),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_free_copy (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (d_i),
      .q_o   (free_q)
  );

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;
  logic clocked_q = 1'b0;
  logic [WIDTH-1:0] d_previous_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    clocked_q <= 1'b1;
    d_previous_q <= d_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    a_voted_equals_reference : assert (voted == reference_q);
    a_gated_equals_plain : assert (gated_q == plain_q);
    if (clocked_q) begin
      a_free_copy_follows : assert (free_q == d_previous_q);
    end
  end
`else
  a_voted_equals_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> voted == reference_q);
  a_gated_equals_plain : assert property (@(posedge clk_i) 1'b1 |-> gated_q == plain_q);
  a_free_copy_follows : assert property (@(posedge clk_i) 1'b1 |=> free_q == $past(d_i));
`endif

endmodule
