`include "bae_assert.svh"

// MAC array: the conv layer hands each group of P activations to the dense layer, which holds it
// for a frame slot
module bae_mac_array
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_next_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [CHANNELS-1:0] operand_i,
    input bae_mac_banks_t bank_i,
    output bae_latent_t [LATENTS-1:0] latent_o,
    output logic upset_o
);

  // Bank fields per layer
  bae_weight_t [1:0][FILTERS-1:0][        TAPS-1:0] conv_weight;
  bae_shift_t  [1:0]                                conv_shift;
  bae_weight_t [1:0][LATENTS-1:0][CONV_OUTPUTS-1:0] dense_weight;
  bae_shift_t  [1:0]                                dense_shift;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign conv_weight[b]  = bank_i[b].conv;
    assign conv_shift[b]   = bank_i[b].conv_shift;
    assign dense_weight[b] = bank_i[b].dense;
    assign dense_shift[b]  = bank_i[b].dense_shift;
  end

  // Layers
  bae_act_t [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] conv_activation;
  logic     [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] conv_nonzero;
  logic     [WORDS_PER_FRAME-1:0]                     dense_phase;
  logic                                               conv_upset;
  logic                                               dense_upset;

  bae_conv_layer u_conv_layer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seq_next_i  (seq_next_i),
      .operand_i   (operand_i),
      .weight_i    (conv_weight),
      .shift_i     (conv_shift),
      .phase_i     (dense_phase),
      .activation_o(conv_activation),
      .nonzero_o   (conv_nonzero),
      .upset_o     (conv_upset)
  );

  bae_dense_layer u_dense_layer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seq_next_i  (seq_next_i),
      .activation_i(conv_activation),
      .nonzero_i   (conv_nonzero),
      .weight_i    (dense_weight),
      .shift_i     (dense_shift),
      .latent_o    (latent_o),
      .phase_o     (dense_phase),
      .upset_o     (dense_upset)
  );

  assign upset_o = conv_upset || dense_upset;

  // Assertions
  `BAE_ASSERT_INIT(a_conv_reads_operands, CONV_ISSUE_START == OPERAND_START)
  `BAE_ASSERT_INIT(a_dense_follows_conv, DENSE_ISSUE_START == CONV_RESULT_START)

  `BAE_ASSERT(a_latent_known, !$isunknown(latent_o), clk_i, rst_ni)

endmodule
