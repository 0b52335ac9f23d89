// Clock gate in front of the copy gates of one copy index of one bank. It
// opens for a write to its bank or for a segment of its bank clocked while its
// copies disagree, which covers every cycle in which a copy gate behind it
// opens. Each group gate keeps its own bank compare and OR in a hierarchy of
// its own, so synthesis shares neither between copy indices.
`include "bae_assert.svh"

(* keep_hierarchy *)
module bae_group_gate #(
    parameter int unsigned BANK_W = 1,
    parameter int unsigned BANK = 0,
    parameter int unsigned SEGMENTS = 32
) (
    input  logic                clk_i,
    input  logic                write_valid_i,
    input  logic [  BANK_W-1:0] write_bank_i,
    input  logic [SEGMENTS-1:0] segment_upset_i,
    output logic                gclk_o
);

  logic enable;

  assign enable = (write_valid_i && write_bank_i == BANK_W'(BANK)) || |segment_upset_i;

  bae_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(enable),
      .gclk_o  (gclk_o)
  );

  // Assertions
  `BAE_ASSERT_INIT(a_bank_in_range, BANK < 2 ** BANK_W)

endmodule
