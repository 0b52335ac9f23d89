// Majority of three built as ab + bc + ca from fixed cells. The consensus
// form keeps the output steady while any single input changes, which a
// restructured two-level form does not; the output drives asynchronous resets.
module bae_vote_cell (
    input  logic a_i,
    input  logic b_i,
    input  logic c_i,
    output logic y_o
);

`ifdef BAE_IHP
  (* keep, dont_touch = 1 *)
  logic ab_n;
  (* keep, dont_touch = 1 *)
  logic bc_n;
  (* keep, dont_touch = 1 *)
  logic ca_n;

  (* keep, dont_touch = 1 *)
  sg13g2_nand2_1 u_ab (
      .A(a_i),
      .B(b_i),
      .Y(ab_n)
  );

  (* keep, dont_touch = 1 *)
  sg13g2_nand2_1 u_bc (
      .A(b_i),
      .B(c_i),
      .Y(bc_n)
  );

  (* keep, dont_touch = 1 *)
  sg13g2_nand2_1 u_ca (
      .A(c_i),
      .B(a_i),
      .Y(ca_n)
  );

  (* keep, dont_touch = 1 *)
  sg13g2_nand3_1 u_or (
      .A(ab_n),
      .B(bc_n),
      .C(ca_n),
      .Y(y_o)
  );
`else
  assign y_o = (a_i & b_i) | (b_i & c_i) | (c_i & a_i);
`endif

endmodule
