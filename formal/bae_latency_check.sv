// Fixed latency at the top level, from each frame's phase 0 to its first output word
module bae_latency_check
  import bae_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [LANES-1:0][LANE_WORD_W-1:0] lane_word_i,
    input logic                              fcmd_i,
    input logic                              scl_i,
    input logic                              sda_i,
    input logic [      6:0]                  i2c_address_i
);

  localparam int unsigned HISTORY = OUTPUT_START;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(WORDS_PER_FRAME - 1);

  logic           sda_oe;
  bae_link_word_t link_word;
  logic           link_sof;
  logic           link_valid;

  bae_top u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lane_word_i  (lane_word_i),
      .fcmd_i       (fcmd_i),
      .scl_i        (scl_i),
      .sda_i        (sda_i),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(i2c_address_i),
      .link_word_o  (link_word),
      .link_sof_o   (link_sof),
      .link_valid_o (link_valid)
  );

  // Frame starts and the events that drop or cut a frame
  logic               run;
  logic [PHASE_W-1:0] phase;
  logic               resync;
  logic               core_reset;
  logic               previous_run_q;
  logic [PHASE_W-1:0] previous_phase_q;
  logic               frame_start;
  logic               phase_jump;
  logic               drop;

  assign run = u_top.seq.run;
  assign phase = u_top.seq.phase;
  assign resync = u_top.fcmd.resync;
  assign core_reset = !u_top.core_rst_n;

  always_ff @(posedge clk_i) begin
    previous_run_q   <= run;
    previous_phase_q <= phase;
  end

  // A phase 0 that does not follow phase 7 in RUN is a re-phase or the start of RUN
  assign frame_start = run && (phase == '0);
  assign phase_jump = frame_start && !(previous_run_q && previous_phase_q == LAST_PHASE);
  assign drop = resync || phase_jump || core_reset;

  // alive_q[a] is a frame whose phase 0 was a cycles ago and that nothing
  // has dropped since. A drop in this cycle spares the frame due now.
  logic [HISTORY:1] alive_q;
  logic [WORDS_PER_FRAME-1:1] sending_q;
  logic sof_expected;
  logic valid_expected;

  always_ff @(posedge clk_i) begin
    alive_q[1] <= frame_start;
    for (int a = 1; a < HISTORY; a++) begin
      alive_q[a+1] <= alive_q[a] && !drop;
    end

    sending_q[1] <= sof_expected;
    for (int w = 1; w < WORDS_PER_FRAME - 1; w++) begin
      sending_q[w+1] <= sending_q[w] && !core_reset;
    end
  end

  assign sof_expected   = alive_q[HISTORY] && !core_reset;
  assign valid_expected = sof_expected || ((|sending_q) && !core_reset);

  // A raw word at the port in cycle T ends the aligned word of cycle T + 2,
  // at the offset of cycle T + 1
  logic [LANES-1:0][LANE_WORD_W-1:0] raw_q            [3];
  logic [LANES-1:0][   OFFSET_W-1:0] offset_q;
  logic [      3:1]                  core_running_q;
  logic [LANES-1:0][LANE_WORD_W-1:0] aligned;
  logic [LANES-1:0][LANE_WORD_W-1:0] aligned_expected;
  logic                              aligned_known;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign aligned[l] = u_top.u_input_capture.g_lane[l].u_lane.aligned_q;
    assign aligned_expected[l] = LANE_WORD_W'({raw_q[2][l], raw_q[1][l]} >> offset_q[l]);

    always_ff @(posedge clk_i) begin
      offset_q[l] <= u_top.u_input_capture.g_lane[l].u_lane.offset_q;
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q[0] <= lane_word_i;
    raw_q[1] <= raw_q[0];
    raw_q[2] <= raw_q[1];
    core_running_q <= {core_running_q[2:1], !core_reset};
  end

  assign aligned_known = (&core_running_q) && !core_reset;

  // Frames that a drop or a cut would lose
  logic frames_in_flight;

  assign frames_in_flight = |alive_q[HISTORY-1:1];

  // Stage controls, against the decode of the view of the same cycle
  localparam int unsigned WORD_START = CAPTURE_START - 1;
  localparam int unsigned LOAD_START = OPERAND_START - 1;
  localparam int unsigned FLAG_START = OPERAND_START + WORDS_PER_FRAME - 1;
  localparam int unsigned ASSEMBLY_START = FRAME_READY - 1;
  localparam int unsigned SEND_START = OUTPUT_START - 1;

  function automatic logic stage_start(input bae_seq_t view, input int unsigned start);
    return (stage_step(view, start) == '0) && stage_record(view, start).valid;
  endfunction

  bae_seq_t                            view;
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

  assign view = u_top.seq;

  for (genvar w = 0; w < WORDS_PER_FRAME; w++) begin : g_slot
    assign slot_enable[w]   = u_top.u_input_capture.slot_enable[w];
    assign slot_expected[w] = word_record.valid && word_step == PHASE_W'(w);
  end

  always_comb begin
    word_step = stage_step(view, WORD_START);
    word_record = stage_record(view, WORD_START);
    select_expected = '0;
    select_expected[{word_record.bank, word_step}] = 1'b1;
    load_expected = stage_start(view, LOAD_START);

    capture_follows = u_top.u_input_capture.shift_select == select_expected;
    capture_follows &= u_top.u_input_capture.first_word == (word_step == '0);
    capture_follows &= slot_enable == slot_expected;
    capture_follows &= u_top.u_input_capture.load_strobe == load_expected;
    capture_follows &= u_top.u_input_capture.operand_enable == {LANES{load_expected}};

    // Slot, write, bank and frame-zero flag of the assembly stage
    assembly_record = stage_record(view, ASSEMBLY_START);
    assembly = {
      u_top.u_framer.assembly_slot,
      u_top.u_framer.frame_write,
      u_top.u_framer.assembly_bank,
      u_top.u_framer.assembly_zero
    };
    assembly_expected[3] = stage_step(view, ASSEMBLY_START) == '0;
    assembly_expected[2] = assembly_expected[3] && assembly_record.valid;
    assembly_expected[1] = assembly_record.bank;
    assembly_expected[0] = assembly_record.frame_zero;
    send_expected = stage_start(view, SEND_START);

    framer_follows = u_top.u_framer.flag_capture == stage_start(view, FLAG_START);
    framer_follows &= assembly == assembly_expected;
    entry_expected = assembly_expected[2] ? 1 << u_top.u_framer.pointer_q : 0;
    framer_follows &= u_top.u_framer.entry_write == entry_expected;
    framer_follows &= u_top.u_framer.send == send_expected;

    start_in_run = !u_top.u_framer.start || view.run;
  end

`ifdef FORMAL
  // Reset in the first cycle, and the history starts empty
  logic started_q = 1'b0;

  initial begin
    alive_q = '0;
    sending_q = '0;
    core_running_q = '0;
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    a_first_word_latency : assert (link_sof == sof_expected);
    a_frame_words : assert (link_valid == valid_expected);
    if (aligned_known) begin
      a_aligned_word_timing : assert (aligned == aligned_expected);
    end
    a_capture_controls : assert (capture_follows);
    a_framer_controls : assert (framer_follows);
    a_start_in_run : assert (start_in_run);
  end

  // Each way of losing a frame is reachable
  always_comb begin
    c_first_word : cover (link_sof);
    c_resync_drops : cover (resync && frames_in_flight);
    c_rephase_drops : cover (phase_jump && previous_run_q && frames_in_flight);
    c_reset_cuts : cover (core_reset && (|sending_q));
  end
`else
  // Set by the testbench once the first cycles after power-up are past
  logic checking;

  // First word
  a_first_word_latency :
  assert property (@(posedge clk_i) disable iff (!checking)
      frame_start ##1 !drop [* HISTORY - 1] ##1 !core_reset |-> link_sof);
  a_first_word_needs_start :
  assert property (@(posedge clk_i) disable iff (!checking) !frame_start |-> ##HISTORY !link_sof);
  a_drop_removes_first_words :
  assert property (@(posedge clk_i) disable iff (!checking)
      resync || phase_jump |=> !link_sof [* HISTORY - 1]);
  a_reset_removes_frames :
  assert property (@(posedge clk_i) disable iff (!checking)
      core_reset |-> !link_valid ##1 !link_sof [* HISTORY]);

  // Frame words
  for (genvar k = 1; k < WORDS_PER_FRAME; k++) begin : g_word
    a_word_follows :
    assert property (@(posedge clk_i) disable iff (!checking)
        link_sof ##1 !core_reset [* k] |-> link_valid && !link_sof);
  end

  a_frame_ends :
  assert property (@(posedge clk_i) disable iff (!checking)
      link_sof ##1 !core_reset [* WORDS_PER_FRAME] |-> !link_valid || link_sof);
  a_no_stray_word :
  assert property (@(posedge clk_i) disable iff (!checking)
      !link_valid ##1 !link_sof |-> !link_valid);

  // Lane timing
  a_aligned_word_timing :
  assert property (@(posedge clk_i) disable iff (!checking)
      aligned_known |-> aligned == aligned_expected);

  // Stage controls
  a_capture_controls :
  assert property (@(posedge clk_i) disable iff (!checking) capture_follows);
  a_framer_controls :
  assert property (@(posedge clk_i) disable iff (!checking) framer_follows);
  a_start_in_run :
  assert property (@(posedge clk_i) disable iff (!checking) u_top.u_framer.start |-> view.run);
`endif

endmodule
