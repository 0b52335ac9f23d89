// Sequencer started from an arbitrary state, with a marker every 8 cycles
module bae_sequencer_recovery
  import bae_pkg::*;
(
    input logic                          clk_i,
    input logic [LANES-1:0]              lane_enable_i,
    input logic [LANES-1:0]              lane_locked_i,
    input logic [LANES-1:0]              lane_early_i,
    input logic [LANES-1:0][PHASE_W-1:0] lane_word_i,
    input logic                          frame_zero_i,
    input logic                          swap_request_i
);

  localparam int unsigned RECOVERY_CYCLES = 16;
  localparam int unsigned AGE_W = 5;

  // Frame slot of the latest live lane, free in the first cycle
  logic [PHASE_W-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    slot_q <= slot_q + 1'b1;
  end

  // Lane status for the next cycle. A live lane holds the latest lane's word or
  // the one after it, and every other lane shows whatever it likes.
  logic             [LANES-1:0] lane_live;
  bae_lane_status_t [LANES-1:0] lane_status;
  bae_config_t                  config_value;
  bae_fcmd_t                    fcmd;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_live[l] = lane_enable_i[l] && lane_locked_i[l];
      lane_status[l].locked = lane_locked_i[l];
      lane_status[l].word = lane_live[l] ? slot_q + 1'b1 + PHASE_W'(lane_early_i[l]) : lane_word_i[l];
    end
    config_value.lane_enable = lane_enable_i;

    fcmd = '0;
    fcmd.frame_zero = frame_zero_i;
  end

  bae_seq_t             seq;
  logic     [LANES-1:0] deskew;
  logic                 active_bank;
  logic                 swap_pending;
  logic     [      1:0] bank_in_use;
  logic                 rephase;
  logic                 upset;

  bae_sequencer u_dut (
      .clk_i         (clk_i),
      .rst_ni        (1'b1),
      .rst_cfg_ni    (1'b1),
      .lane_status_i (lane_status),
      .config_i      (config_value),
      .fcmd_i        (fcmd),
      .swap_request_i(swap_request_i),
      .seq_o         (seq),
      .deskew_o      (deskew),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending),
      .bank_in_use_o (bank_in_use),
      .rephase_o     (rephase),
      .upset_o       (upset)
  );

  logic aligned;

  assign aligned = seq.run && (seq.phase == slot_q);

`ifdef FORMAL
  // Cycle count, where cycle 0 is the first cycle announced by a lane status
  // that the sequencer has seen
  logic             started_q = 1'b0;
  logic [AGE_W-1:0] age_q = '0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (started_q && age_q != AGE_W'(RECOVERY_CYCLES)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Lanes hold their configuration, and at least one live lane is the latest
  logic [LANES-1:0] enable_q;
  logic [LANES-1:0] locked_q;
  logic [LANES-1:0] early_q;

  always_ff @(posedge clk_i) begin
    enable_q <= lane_enable_i;
    locked_q <= lane_locked_i;
    early_q  <= lane_early_i;
  end

  always_comb begin
    assume (|(lane_live & ~lane_early_i));
    if (started_q) begin
      assume (lane_enable_i == enable_q);
      assume (lane_locked_i == locked_q);
      assume (lane_early_i == early_q);
    end
  end

  always_comb begin
    if (started_q && age_q >= AGE_W'(RECOVERY_CYCLES - 1)) begin
      a_aligned_after_recovery : assert (aligned);
    end
  end

  // The bound is tight: RUN at a wrong phase, markers in cycles 7 and 15
  logic worst_case_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (started_q && age_q == '0) begin
      worst_case_q <= seq.run && !aligned && slot_q == PHASE_W'(1);
    end
  end

  always_comb begin
    if (started_q) begin
      c_worst_case :
      cover (worst_case_q && age_q == AGE_W'(RECOVERY_CYCLES - 2) && seq.run && !aligned);
    end
  end
`else
  // The testbench scrambles every register in a restart cycle and leaves the
  // lanes alone for at least STAY_CYCLES after recovery
  localparam int unsigned STAY_CYCLES = 48;

  logic restart;

  a_recovers :
  assert property (@(posedge clk_i) restart |-> ##RECOVERY_CYCLES aligned [* STAY_CYCLES]);
`endif

endmodule
