// One copy of a triplicated register, kept as its own hierarchy
(* keep_hierarchy *)
module bae_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* keep *) logic [WIDTH-1:0] q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q <= RESET_VALUE;
    end else begin
      q_q <= d_i;
    end
  end

  assign q_o = q_q;

endmodule
