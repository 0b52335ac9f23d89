`include "bae_assert.svh"

// Fast-command decoder. The line is sampled, shifted into an 8-bit word and
// compared with IDLE in every cycle, so while hunting we try each bit offset
// as it comes by and lock after four IDLE words in a row at one offset.
// Locked, the word at the locked offset is decoded once every 8 cycles, and a
// run of eight invalid words sends us back to hunting. All state is
// triplicated and self-correcting, so no single upset can make or lose a
// command.
module bae_fcmd_decoder
  import bae_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      fcmd_i,
    output bae_fcmd_t fcmd_o,
    output bae_fcmd_t fcmd_next_o,
    output logic      locked_o,
    output logic      invalid_o,
    output logic      upset_o
);

  localparam int unsigned WORD_BITS = 8;
  localparam int unsigned POSITION_W = $clog2(WORD_BITS);
  localparam int unsigned WORD_COUNT_W = $clog2(FCMD_UNLOCK_WORDS);

  // fcmd_o.reset rises one cycle ahead of the core reset and falls two
  // cycles ahead of its release, because bae_reset_sync adds one cycle on
  // entry and two on release.
  localparam int unsigned RESET_HOLD_CYCLES = FAST_RESET_CYCLES - 1;
  localparam int unsigned RESET_COUNT_W = $clog2(RESET_HOLD_CYCLES + 1);
  localparam int unsigned COMMAND_BITS = 5;

  // Line sampling
  logic sample_q;
  logic [WORD_BITS-1:0] shift_q;
  logic sample_mismatch;
  logic shift_mismatch;

  // Reset to ones, so the bits left from reset can never complete an IDLE
  // with the first bits sampled
  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sample (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fcmd_i),
      .q_o       (sample_q),
      .mismatch_o(sample_mismatch)
  );

  bae_tmr_reg #(
      .WIDTH      (WORD_BITS),
      .RESET_VALUE('1)
  ) u_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({shift_q[WORD_BITS-2:0], sample_q}),
      .q_o       (shift_q),
      .mismatch_o(shift_mismatch)
  );

  // Word alignment
  logic [POSITION_W-1:0] position_d;
  logic [POSITION_W-1:0] position_q;
  logic locked_d;
  logic locked_q;
  logic [WORD_COUNT_W-1:0] word_count_d;
  logic [WORD_COUNT_W-1:0] word_count_q;
  logic position_mismatch;

  logic word_end;
  logic word_idle;
  bae_fcmd_t word_command;
  logic word_invalid;

  always_comb begin
    word_end = position_q == POSITION_W'(WORD_BITS - 1);
    word_idle = shift_q == FCMD_IDLE;

    // Decode at the locked offset
    word_command = '0;
    word_command.reset = locked_q && word_end && shift_q == FCMD_RESET;
    word_command.resync = locked_q && word_end && shift_q == FCMD_RESYNC;
    word_command.frame_zero = locked_q && word_end && shift_q == FCMD_FRAME_ZERO;
    word_invalid = locked_q && word_end && !word_idle && word_command == '0;

    // Hunt and lock
    position_d = position_q + 1'b1;
    locked_d = locked_q;
    word_count_d = word_count_q;

    if (!locked_q) begin
      if (word_idle) begin
        // An IDLE off the current offset restarts the run there
        if (!word_end) begin
          position_d   = '0;
          word_count_d = WORD_COUNT_W'(1);
        end else if (word_count_q == WORD_COUNT_W'(FCMD_LOCK_WORDS - 1)) begin
          locked_d = 1'b1;
          word_count_d = '0;
        end else begin
          word_count_d = word_count_q + 1'b1;
        end
      end else if (word_end) begin
        word_count_d = '0;
      end
    end else if (word_invalid) begin
      if (word_count_q == WORD_COUNT_W'(FCMD_UNLOCK_WORDS - 1)) begin
        locked_d = 1'b0;
        word_count_d = '0;
      end else begin
        word_count_d = word_count_q + 1'b1;
      end
    end else if (word_end) begin
      word_count_d = '0;
    end
  end

  bae_tmr_reg #(
      .WIDTH(POSITION_W)
  ) u_position (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (position_d),
      .q_o       (position_q),
      .mismatch_o(position_mismatch)
  );

  // Effects
  logic [RESET_COUNT_W-1:0] reset_count_d;
  logic [RESET_COUNT_W-1:0] reset_count_q;
  logic pending_resync_q;
  logic pending_frame_zero_q;
  logic resync_q;
  logic frame_zero_q;
  logic invalid_q;
  logic [COMMAND_BITS-1:0] command_d;
  logic hold_mismatch;
  logic command_mismatch;

  always_comb begin
    reset_count_d = reset_count_q;
    if (word_command.reset) begin
      reset_count_d = RESET_COUNT_W'(RESET_HOLD_CYCLES);
    end else if (reset_count_q != '0) begin
      reset_count_d = reset_count_q - 1'b1;
    end
  end

  // Lock state, word count and reset count hold while locked to a quiet
  // line, and so do the command strobes, so both groups are clocked on change
  bae_tmr_reg #(
      .WIDTH          (1 + WORD_COUNT_W + RESET_COUNT_W),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_hold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({locked_d, word_count_d, reset_count_d}),
      .q_o       ({locked_q, word_count_q, reset_count_q}),
      .mismatch_o(hold_mismatch)
  );

  assign command_d = {
    word_command.resync,
    word_command.frame_zero,
    pending_resync_q,
    pending_frame_zero_q,
    word_invalid
  };

  bae_tmr_reg #(
      .WIDTH          (COMMAND_BITS),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_command (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (command_d),
      .q_o       ({pending_resync_q, pending_frame_zero_q, resync_q, frame_zero_q, invalid_q}),
      .mismatch_o(command_mismatch)
  );

  // Outputs
  always_comb begin
    fcmd_o = '0;
    fcmd_o.reset = reset_count_q != '0;
    fcmd_o.resync = resync_q;
    fcmd_o.frame_zero = frame_zero_q;

    fcmd_next_o = '0;
    fcmd_next_o.resync = pending_resync_q;
    fcmd_next_o.frame_zero = pending_frame_zero_q;
  end

  assign locked_o = locked_q;
  assign invalid_o = invalid_q;
  assign upset_o = sample_mismatch | shift_mismatch | position_mismatch | hold_mismatch
                 | command_mismatch;

  // Assertions
  `BAE_ASSERT_INIT(a_count_width, FCMD_LOCK_WORDS <= FCMD_UNLOCK_WORDS)
  `BAE_ASSERT_INIT(a_idle_starts_low, !FCMD_IDLE[WORD_BITS-1])

  `BAE_ASSERT(a_hunt_count, !locked_q |-> word_count_q < WORD_COUNT_W'(FCMD_LOCK_WORDS), clk_i,
              rst_ni)
  `BAE_ASSERT(a_one_effect, $onehot0({resync_q, frame_zero_q}), clk_i, rst_ni)
  `BAE_ASSERT(a_command_at_word_end, word_command != '0 |-> locked_q && word_end, clk_i, rst_ni)
  `BAE_ASSERT(a_invalid_locked, invalid_o |-> $past(locked_q), clk_i, rst_ni)
  `BAE_ASSERT(a_reset_start, word_command.reset |=> fcmd_o.reset, clk_i, rst_ni)

  `BAE_ASSERT(a_next_effects, 1'b1 |=> fcmd_o.resync == $past(fcmd_next_o.resync)
                              && fcmd_o.frame_zero == $past(fcmd_next_o.frame_zero), clk_i, rst_ni)

  // The word sits in shift_q two cycles after its last bit was at the port
  `BAE_ASSERT(a_resync_delay, fcmd_o.resync == $past(word_command.resync, FCMD_EFFECT_DELAY - 2),
              clk_i, rst_ni)
  `BAE_ASSERT(a_frame_zero_delay, fcmd_o.frame_zero == $past(word_command.frame_zero,
                                                             FCMD_EFFECT_DELAY - 2), clk_i, rst_ni)

endmodule
