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
`endif

endmodule
