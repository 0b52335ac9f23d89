`include "bae_assert.svh"

// One input lane. The raw word and the one before it form a 64-bit window,
// and the 32 bits at the lane's bit offset are registered as the aligned word,
// which always ends in the newest raw word. While hunting we check every
// aligned header against the frame pattern and slip the offset by one bit on
// a header that cannot belong to a frame. Sixteen accepted headers lock the
// lane, which then counts its own word index and falls back to hunting after
// four bad headers or four bad frames in a row.
module bae_lane_rx
  import bae_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic             [LANE_WORD_W-1:0] word_i,
    output logic             [LANE_WORD_W-1:0] aligned_o,
    output logic                               locked_o,
    output bae_lane_status_t                   status_o,
    output logic                               loss_o,
    output logic                               upset_o
);

  localparam int unsigned HEADER_W = $bits(HEADER_START);
  localparam int unsigned RUN_W = $clog2(LOCK_HEADERS + 1);
  localparam int unsigned BAD_HEADERS_W = $clog2(UNLOCK_HEADERS);
  localparam int unsigned BAD_FRAMES_W = $clog2(UNLOCK_FRAMES);
  localparam logic [PHASE_W-1:0] LAST_WORD = PHASE_W'(WORDS_PER_FRAME - 1);
  localparam logic [RUN_W-1:0] LOCK_RUN = RUN_W'(LOCK_HEADERS - 1);
  localparam logic [BAD_HEADERS_W-1:0] LAST_BAD_HEADER = BAD_HEADERS_W'(UNLOCK_HEADERS - 1);
  localparam logic [BAD_FRAMES_W-1:0] LAST_BAD_FRAME = BAD_FRAMES_W'(UNLOCK_FRAMES - 1);

  // For two cycles after reset the aligned register shows words built from
  // reset values, so they are not checked.
  localparam int unsigned SKIP_W = 2;
  localparam logic [SKIP_W-1:0] SKIP_AFTER_RESET = SKIP_W'(2);
  localparam logic [SKIP_W-1:0] SKIP_AFTER_SLIP = SKIP_W'(1);

  // Lock state group
  localparam int unsigned STATE_W = $bits(bae_lane_state_e);
  localparam int unsigned LOCK_W = STATE_W + OFFSET_W + RUN_W + SKIP_W + BAD_HEADERS_W
      + BAD_FRAMES_W + 1;
  localparam logic [LOCK_W-1:0] LOCK_RESET = {
    LANE_HUNT, OFFSET_W'(0), RUN_W'(0), SKIP_AFTER_RESET, BAD_HEADERS_W'(0), BAD_FRAMES_W'(0), 1'b0
  };

  // Bytes of the previous raw word
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTES = LANE_WORD_W / BYTE_W;

  // Raw words and aligner
  logic [LANE_WORD_W-1:0] raw_q;
  logic [LANE_WORD_W-1:0] previous_q;
  logic [2*LANE_WORD_W-1:0] window;
  logic [LANE_WORD_W-1:0] aligned_d;
  logic [LANE_WORD_W-1:0] aligned_q;
  logic [OFFSET_W-1:0] offset_d;
  logic [OFFSET_W-1:0] offset_q;

  assign window = {previous_q, raw_q};
  assign aligned_d = LANE_WORD_W'(window >> offset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q     <= '0;
      aligned_q <= '0;
    end else begin
      raw_q     <= word_i;
      aligned_q <= aligned_d;
    end
  end

  // Previous raw word, one gate per byte
  // The aligned word takes bit b of the previous raw word only at an offset
  // above b, so a byte loads only while the offset of the next cycle reads it,
  // and at offset 0 the whole word holds. The enable compares offset_d, not
  // offset_q, so that a byte is already current in the first cycle after a slip.
  for (genvar b = 0; b < BYTES; b++) begin : g_previous
    logic byte_clock;
    logic [BYTE_W-1:0] byte_q;

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(offset_d > OFFSET_W'(b * BYTE_W)),
        .gclk_o  (byte_clock)
    );

    always_ff @(posedge byte_clock or negedge rst_ni) begin
      if (!rst_ni) begin
        byte_q <= '0;
      end else begin
        byte_q <= raw_q[b*BYTE_W+:BYTE_W];
      end
    end

    assign previous_q[b*BYTE_W+:BYTE_W] = byte_q;

    `BAE_ASSERT(a_previous_current,
                offset_q > OFFSET_W'(b * BYTE_W) |-> byte_q == $past(raw_q[b*BYTE_W+:BYTE_W]),
                clk_i, rst_ni)
  end

  // Lock state
  bae_lane_state_e state_d;
  bae_lane_state_e state_q;
  logic [STATE_W-1:0] state_vote;
  logic [RUN_W-1:0] run_d;
  logic [RUN_W-1:0] run_q;
  logic [PHASE_W-1:0] word_d;
  logic [PHASE_W-1:0] word_q;
  logic [SKIP_W-1:0] skip_d;
  logic [SKIP_W-1:0] skip_q;
  logic [BAD_HEADERS_W-1:0] bad_headers_d;
  logic [BAD_HEADERS_W-1:0] bad_headers_q;
  logic [BAD_FRAMES_W-1:0] bad_frames_d;
  logic [BAD_FRAMES_W-1:0] bad_frames_q;
  logic frame_bad_d;
  logic frame_bad_q;

  logic lock_mismatch;
  logic word_mismatch;

  // Everything but the word count holds while the lane is locked and clean,
  // so it is one group clocked on change
  bae_tmr_reg #(
      .WIDTH          (LOCK_W),
      .RESET_VALUE    (LOCK_RESET),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_lock (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({state_d, offset_d, run_d, skip_d, bad_headers_d, bad_frames_d, frame_bad_d}),
      .q_o       ({state_vote, offset_q, run_q, skip_q, bad_headers_q, bad_frames_q, frame_bad_q}),
      .mismatch_o(lock_mismatch)
  );

  assign state_q = bae_lane_state_e'(state_vote);

  bae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_word (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (word_d),
      .q_o       (word_q),
      .mismatch_o(word_mismatch)
  );

  assign upset_o = lock_mismatch | word_mismatch;

  // Header checks
  logic [HEADER_W-1:0] header;
  logic [PHASE_W-1:0] trailing_limit;
  logic start_acceptable;
  logic next_acceptable;
  logic [PHASE_W-1:0] accepted_word;
  logic header_bad;
  logic frame_bad;
  logic loss;

  assign header = aligned_q[LANE_WORD_W-1-:HEADER_W];

  // While hunting, word_q counts the 0101 headers accepted since the last
  // 1010 or since the run began. A 1010 is acceptable only when it follows
  // min(run, 7) such headers, and a 0101 only while fewer than 7 trail.
  assign trailing_limit = (run_q < RUN_W'(LAST_WORD)) ? PHASE_W'(run_q) : LAST_WORD;
  assign start_acceptable = (header == HEADER_START) && (word_q == trailing_limit);
  assign next_acceptable = (header == HEADER_NEXT) && (word_q != LAST_WORD);
  assign accepted_word = start_acceptable ? '0 : word_q + 1'b1;

  // Once locked, word_q is the index of the word in the aligned register
  assign header_bad = header != ((word_q == '0) ? HEADER_START : HEADER_NEXT);
  assign frame_bad = frame_bad_q || header_bad;

  always_comb begin
    state_d       = state_q;
    offset_d      = offset_q;
    run_d         = run_q;
    word_d        = word_q;
    skip_d        = skip_q;
    bad_headers_d = '0;
    bad_frames_d  = '0;
    frame_bad_d   = 1'b0;
    loss          = 1'b0;

    case (state_q)
      LANE_HUNT: begin
        if (skip_q != '0) begin
          skip_d = skip_q - 1'b1;
        end else if (start_acceptable || next_acceptable) begin
          run_d  = run_q + 1'b1;
          word_d = accepted_word;
          if (run_q == LOCK_RUN) begin
            state_d = LANE_LOCKED;
            run_d   = '0;
            word_d  = accepted_word + 1'b1;
          end
        end else begin
          offset_d = offset_q + 1'b1;
          run_d    = '0;
          word_d   = '0;
          skip_d   = SKIP_AFTER_SLIP;
        end
      end

      LANE_LOCKED: begin
        word_d = word_q + 1'b1;

        bad_headers_d = header_bad ? bad_headers_q + 1'b1 : '0;
        if (header_bad && bad_headers_q == LAST_BAD_HEADER) begin
          loss = 1'b1;
        end

        if (word_q == LAST_WORD) begin
          bad_frames_d = frame_bad ? bad_frames_q + 1'b1 : '0;
          if (frame_bad && bad_frames_q == LAST_BAD_FRAME) begin
            loss = 1'b1;
          end
        end else begin
          bad_frames_d = bad_frames_q;
          frame_bad_d  = frame_bad;
        end

        if (loss) begin
          state_d       = LANE_HUNT;
          run_d         = '0;
          word_d        = '0;
          bad_headers_d = '0;
          bad_frames_d  = '0;
          frame_bad_d   = 1'b0;
        end
      end

      default: begin
        state_d = LANE_HUNT;
        run_d   = '0;
        word_d  = '0;
        skip_d  = '0;
      end
    endcase
  end

  // Outputs
  assign aligned_o = aligned_q;
  assign locked_o = state_q == LANE_LOCKED;
  assign loss_o = loss;
  assign status_o.locked = state_d == LANE_LOCKED;
  assign status_o.word = (state_d == LANE_LOCKED) ? word_d : '0;

  // Assertions
  `BAE_ASSERT(a_state_legal, state_q inside {LANE_HUNT, LANE_LOCKED}, clk_i, rst_ni)
  `BAE_ASSERT(a_run_range, run_q <= RUN_W'(LOCK_HEADERS), clk_i, rst_ni)
  `BAE_ASSERT(a_skip_range, skip_q <= SKIP_AFTER_RESET, clk_i, rst_ni)
  `BAE_ASSERT(a_offset_hunt_only, offset_d != offset_q |-> state_q == LANE_HUNT, clk_i, rst_ni)
  `BAE_ASSERT(a_slip_by_one, offset_d != offset_q |-> offset_d == offset_q + 1'b1, clk_i, rst_ni)
  `BAE_ASSERT(a_slip_skips_next, offset_d != offset_q |=> offset_d == offset_q, clk_i, rst_ni)
  `BAE_ASSERT(a_locked_counts, locked_o && status_o.locked |=> word_q == $past(word_q) + 1'b1,
              clk_i, rst_ni)
  `BAE_ASSERT(a_loss_when_locked, loss_o |-> locked_o && !status_o.locked, clk_i, rst_ni)

endmodule
