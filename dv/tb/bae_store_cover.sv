// Cover point of the weight store's per-copy clock gates, bound into
// bae_weight_store. The unit test is the only place that forces one copy's
// gate enable, so this file is built there alone.
module bae_store_cover
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;

  logic [BANKS-1:0][SEGMENTS-1:0][COPIES-1:0] copy_enable;
  logic                                       enables_differ;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        assign copy_enable[b][s][c] =
            bae_weight_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.enable_i;
      end
    end
  end

  always_comb begin
    enables_differ = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        if (copy_enable[b][s] != '0 && copy_enable[b][s] != '1) enables_differ = 1'b1;
      end
    end
  end

  // One copy's gate closed while its segment is clocked
  c_review_s5_copy_gate_differs: cover property (@(posedge clk_i) rst_ni && enables_differ);

endmodule

bind bae_weight_store bae_store_cover u_store_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
