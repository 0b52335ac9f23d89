// Sequencer and the stage controls of input capture and framer started from
// an arbitrary state, with a marker every 8 cycles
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
  bae_fcmd_t                    fcmd_next;
  logic                         frame_zero_q;

  // FRAME_ZERO as the decoder gives it, announced a cycle ahead
  always_ff @(posedge clk_i) begin
    frame_zero_q <= frame_zero_i;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_live[l] = lane_enable_i[l] && lane_locked_i[l];
      lane_status[l].locked = lane_locked_i[l];
      lane_status[l].word = lane_live[l] ? slot_q + 1'b1 + PHASE_W'(lane_early_i[l]) : lane_word_i[l];
    end
    config_value.lane_enable = lane_enable_i;

    fcmd = '0;
    fcmd.frame_zero = frame_zero_q;
    fcmd_next = '0;
    fcmd_next.frame_zero = frame_zero_i;
  end

  bae_seq_t             seq;
  bae_seq_t             seq_next;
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
      .fcmd_next_i   (fcmd_next),
      .swap_request_i(swap_request_i),
      .seq_o         (seq),
      .seq_next_o    (seq_next),
      .deskew_o      (deskew),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending),
      .bank_in_use_o (bank_in_use),
      .rephase_o     (rephase),
      .upset_o       (upset)
  );

  logic aligned;

  assign aligned = seq.run && (seq.phase == slot_q);

  // Stage units. Only their controls matter here, so the lanes, banks and
  // latents are tied off.
  bae_lane_status_t [   LANES-1:0] capture_status;
  bae_act_t         [CHANNELS-1:0] operand;
  logic                            frame_lane_error;
  logic             [   LANES-1:0] lane_error;
  logic             [   LANES-1:0] lane_loss;
  logic                            capture_upset;
  bae_link_word_t                  link_word;
  logic                            link_sof;
  logic                            link_valid;
  logic                            framer_upset;

  bae_input_capture u_capture (
      .clk_i             (clk_i),
      .rst_ni            (1'b1),
      .lane_word_i       ('0),
      .config_i          (config_value),
      .seq_next_i        (seq_next),
      .deskew_i          (deskew),
      .calib_i           ('0),
      .lane_status_o     (capture_status),
      .operand_o         (operand),
      .frame_lane_error_o(frame_lane_error),
      .lane_error_o      (lane_error),
      .lane_loss_o       (lane_loss),
      .upset_o           (capture_upset)
  );

  bae_framer u_framer (
      .clk_i             (clk_i),
      .rst_ni            (1'b1),
      .seq_next_i        (seq_next),
      .run_i             (seq.run),
      .latent_i          ('0),
      .frame_lane_error_i(1'b0),
      .link_word_o       (link_word),
      .link_sof_o        (link_sof),
      .link_valid_o      (link_valid),
      .upset_o           (framer_upset)
  );

  // Stage controls, against the decode of the view of the same cycle
  localparam int unsigned WORD_START = CAPTURE_START - 1;
  localparam int unsigned LOAD_START = OPERAND_START - 1;
  localparam int unsigned FLAG_START = OPERAND_START + WORDS_PER_FRAME - 1;
  localparam int unsigned ASSEMBLY_START = FRAME_READY - 1;
  localparam int unsigned SEND_START = OUTPUT_START - 1;

  function automatic logic stage_start(input bae_seq_t view, input int unsigned start);
    return (stage_step(view, start) == '0) && stage_record(view, start).valid;
  endfunction

  logic        [          PHASE_W-1:0] word_step;
  bae_record_t                         word_record;
  bae_record_t                         assembly_record;
  logic        [2*WORDS_PER_FRAME-1:0] select_expected;
  logic        [  WORDS_PER_FRAME-1:0] slot_enable;
  logic        [  WORDS_PER_FRAME-1:0] slot_expected;
  logic                                load_expected;
  logic        [                  3:0] assembly;
  logic        [                  3:0] assembly_expected;
  logic                                send_expected;
  int unsigned                         entry_expected;
  logic                                capture_follows;
  logic                                framer_follows;
  logic                                start_in_run;

  for (genvar w = 0; w < WORDS_PER_FRAME; w++) begin : g_slot
    assign slot_enable[w]   = u_capture.slot_enable[w];
    assign slot_expected[w] = word_record.valid && word_step == PHASE_W'(w);
  end

  always_comb begin
    word_step = stage_step(seq, WORD_START);
    word_record = stage_record(seq, WORD_START);
    select_expected = '0;
    select_expected[{word_record.bank, word_step}] = 1'b1;
    load_expected = stage_start(seq, LOAD_START);

    capture_follows = u_capture.shift_select == select_expected;
    capture_follows &= u_capture.first_word == (word_step == '0);
    capture_follows &= slot_enable == slot_expected;
    capture_follows &= u_capture.load_strobe == load_expected;
    capture_follows &= u_capture.operand_enable == {LANES{load_expected}};

    // Slot, write, bank and frame-zero flag of the assembly stage
    assembly_record = stage_record(seq, ASSEMBLY_START);
    assembly = {
      u_framer.assembly_slot, u_framer.frame_write, u_framer.assembly_bank, u_framer.assembly_zero
    };
    assembly_expected[3] = stage_step(seq, ASSEMBLY_START) == '0;
    assembly_expected[2] = assembly_expected[3] && assembly_record.valid;
    assembly_expected[1] = assembly_record.bank;
    assembly_expected[0] = assembly_record.frame_zero;
    send_expected = stage_start(seq, SEND_START);

    framer_follows = u_framer.flag_capture == stage_start(seq, FLAG_START);
    framer_follows &= assembly == assembly_expected;
    entry_expected = assembly_expected[2] ? 1 << u_framer.pointer_q : 0;
    framer_follows &= u_framer.entry_write == entry_expected;
    framer_follows &= u_framer.send == send_expected;

    start_in_run = !u_framer.start || seq.run;
  end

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

  // The stage controls are free in the first cycle and follow the view from
  // cycle 0. A frame starts only in RUN, also in the first cycle.
  always_comb begin
    if (started_q) begin
      a_capture_controls : assert (capture_follows);
      a_framer_controls : assert (framer_follows);
    end
    a_start_in_run : assert (start_in_run);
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
  a_capture_controls :
  assert property (@(posedge clk_i) !restart |-> capture_follows);
  a_framer_controls :
  assert property (@(posedge clk_i) !restart |-> framer_follows);
  a_start_in_run :
  assert property (@(posedge clk_i) u_framer.start |-> seq.run);
`endif

endmodule
