// Sequencer with one copy of every voted register upset, against a fault-free one
module bae_sequencer_miter
  import bae_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rst_cfg_ni,
    input bae_lane_status_t [LANES-1:0] lane_status_i,
    input bae_config_t                  config_i,
    input bae_fcmd_t                    fcmd_i,
    input bae_fcmd_t                    fcmd_next_i,
    input logic                         swap_request_i
);

  // Outputs of one instance, upset_o left out
  typedef struct packed {
    bae_seq_t         seq;
    bae_seq_t         seq_next;
    logic [LANES-1:0] deskew;
    logic             active_bank;
    logic             swap_pending;
    logic [1:0]       bank_in_use;
    logic             rephase;
  } bae_sequencer_view_t;

  bae_sequencer_view_t reference;
  bae_sequencer_view_t faulty;
  logic                reference_upset;
  logic                faulty_upset;

  bae_sequencer u_reference (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_cfg_ni    (rst_cfg_ni),
      .lane_status_i (lane_status_i),
      .config_i      (config_i),
      .fcmd_i        (fcmd_i),
      .fcmd_next_i   (fcmd_next_i),
      .swap_request_i(swap_request_i),
      .seq_o         (reference.seq),
      .seq_next_o    (reference.seq_next),
      .deskew_o      (reference.deskew),
      .active_bank_o (reference.active_bank),
      .swap_pending_o(reference.swap_pending),
      .bank_in_use_o (reference.bank_in_use),
      .rephase_o     (reference.rephase),
      .upset_o       (reference_upset)
  );

  bae_sequencer u_faulty (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_cfg_ni    (rst_cfg_ni),
      .lane_status_i (lane_status_i),
      .config_i      (config_i),
      .fcmd_i        (fcmd_i),
      .fcmd_next_i   (fcmd_next_i),
      .swap_request_i(swap_request_i),
      .seq_o         (faulty.seq),
      .seq_next_o    (faulty.seq_next),
      .deskew_o      (faulty.deskew),
      .active_bank_o (faulty.active_bank),
      .swap_pending_o(faulty.swap_pending),
      .bank_in_use_o (faulty.bank_in_use),
      .rephase_o     (faulty.rephase),
      .upset_o       (faulty_upset)
  );

`ifdef FORMAL
  // Both resets in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni && !rst_cfg_ni);
    end
  end

  always_comb begin
    a_outputs_equal : assert (faulty == reference);
  end
`else
  a_outputs_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_cfg_ni) 1'b1 |-> faulty == reference);
`endif

endmodule
