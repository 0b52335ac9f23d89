`include "bae_assert.svh"

// Layer sequencer. A free-running phase counter is locked to the frame
// marker, the frame start of the latest enabled and locked lane, and every
// stage decodes its controls from that phase and from the per-frame records
// kept here. All decisions are taken one cycle ahead from the lane status of
// the next cycle, so phase, state, records and deskews are registered and
// still right in the cycle they describe. The weight-bank state sits in the
// configuration reset domain and is kept through a fast RESET.
module bae_sequencer
  import bae_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         rst_cfg_ni,
    input  bae_lane_status_t [LANES-1:0] lane_status_i,
    input  bae_config_t                  config_i,
    // The reset field acts through rst_ni, so it is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bae_fcmd_t                    fcmd_i,
    input  bae_fcmd_t                    fcmd_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         swap_request_i,
    output bae_seq_t                     seq_o,
    output bae_seq_t                     seq_next_o,
    output logic             [LANES-1:0] deskew_o,
    output logic                         active_bank_o,
    output logic                         swap_pending_o,
    output logic             [      1:0] bank_in_use_o,
    output logic                         rephase_o,
    output logic                         upset_o
);

  localparam int unsigned TMR_REGISTERS = 12;
  localparam int unsigned STATE_W = $bits(bae_seq_state_e);
  localparam int unsigned RECORDS_W = RECORDS * $bits(bae_record_t);
  localparam logic [PHASE_W-1:0] LAST_WORD = PHASE_W'(WORDS_PER_FRAME - 1);
  localparam int unsigned IN_USE_RECORDS = (IN_USE_CYCLES + WORDS_PER_FRAME - 1) / WORDS_PER_FRAME;

  // Voted state
  logic [STATE_W-1:0] state_bits;
  bae_seq_state_e state_q;
  logic [PHASE_W-1:0] phase_q;
  logic miss_q;
  bae_record_t [RECORDS-1:0] records_q;
  logic [PHASE_W-1:0] phase_counted_q;
  logic [LANES-1:0] deskew_q;
  logic [LANES-1:0] deskew_previous_q;
  logic [LANES-1:0] drift_seen_q;
  logic zero_pending_q;
  logic rephase_q;
  logic active_bank_q;
  logic swap_pending_q;

  // Next state
  bae_seq_state_e state_d;
  logic [PHASE_W-1:0] phase_d;
  logic miss_d;
  bae_record_t [RECORDS-1:0] records_d;
  logic [LANES-1:0] deskew_d;
  logic [LANES-1:0] drift_seen_d;
  logic zero_pending_d;
  logic rephase_d;
  logic active_bank_d;
  logic swap_pending_d;

  // This cycle
  logic illegal_state;
  logic forced_acquire;
  logic run;
  logic [PHASE_W-1:0] phase;
  logic [LANES-1:0] deskew;
  bae_record_t [RECORDS-1:0] records;
  logic swap;
  logic active_bank;
  logic swap_pending;

  // Next cycle
  logic [LANES-1:0] lane_live;
  logic start_seen;
  logic end_seen;
  logic marker;
  logic [PHASE_W-1:0] phase_count;
  logic acquire;
  logic miss;
  logic rephase;
  logic phase_load;
  logic frame_start;
  logic zero_request;
  bae_record_t new_record;
  logic [LANES-1:0] drift;

  logic [TMR_REGISTERS-1:0] mismatch;

  // Current state
  // A RESYNC pulse or an illegal state encoding puts the cycle itself in
  // ACQUIRE. Records are valid only in RUN, and the registers are rewritten
  // from this view, so invalidated records stay invalid.
  assign state_q = bae_seq_state_e'(state_bits);
  assign illegal_state = !(state_q inside {SEQ_ACQUIRE, SEQ_RUN});
  assign forced_acquire = fcmd_i.resync || illegal_state;
  assign run = !forced_acquire && (state_q == SEQ_RUN);

  // RESYNC arrives too late for the decision taken in the previous cycle, so
  // a marker in the pulse cycle is undone here. The counted phase and the
  // deskews of the previous cycle stand in for whatever that marker loaded.
  assign phase = fcmd_i.resync ? phase_counted_q : phase_q;
  assign deskew = fcmd_i.resync ? deskew_previous_q : deskew_q;

  always_comb begin
    records = records_q;
    for (int n = 0; n < RECORDS; n++) begin
      records[n].valid = records_q[n].valid && run;
    end
    if (phase == '0 && fcmd_i.frame_zero) begin
      records[0].frame_zero = 1'b1;
    end
  end

  // Bank swap
  // The core reset is read as data here because no swap may happen while the
  // phase counter sits at its reset value.
  assign swap = swap_pending_q && (phase == '0) && rst_ni;
  assign active_bank = active_bank_q ^ swap;
  assign swap_pending = swap_pending_q && !swap;
  assign active_bank_d = active_bank;
  assign swap_pending_d = swap_pending || swap_request_i;

  always_comb begin
    bank_in_use_o = '0;
    bank_in_use_o[active_bank] = 1'b1;
    for (int n = 0; n < IN_USE_RECORDS; n++) begin
      if (records[n].valid) begin
        bank_in_use_o[records[n].bank] = 1'b1;
      end
    end
  end

  // Marker of the next cycle
  always_comb begin
    start_seen = 1'b0;
    end_seen   = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_live[l] = config_i.lane_enable[l] && lane_status_i[l].locked;
      if (lane_live[l] && lane_status_i[l].word == '0) begin
        start_seen = 1'b1;
      end
      if (lane_live[l] && lane_status_i[l].word == LAST_WORD) begin
        end_seen = 1'b1;
      end
    end
    marker = start_seen && !end_seen;
  end

  // Phase, state and misses
  always_comb begin
    phase_count = phase + 1'b1;
    acquire = !run && marker;
    miss = run && marker && (phase_count != '0);
    rephase = miss && miss_q;
    phase_load = acquire || rephase;
    frame_start = phase_load || (phase_count == '0);

    state_d = (run || acquire) ? SEQ_RUN : SEQ_ACQUIRE;
    phase_d = phase_load ? '0 : phase_count;
    miss_d = run && (marker ? (miss && !miss_q) : miss_q);
    rephase_d = rephase;
  end

  // Records
  // The new record takes the bank after the swap that its phase 0 makes, so
  // a request in this cycle already counts.
  always_comb begin
    zero_request = fcmd_i.frame_zero && (phase != '0);

    new_record.valid = (state_d == SEQ_RUN);
    new_record.bank = active_bank_d ^ swap_pending_d;
    new_record.frame_zero = phase_load || zero_pending_q || zero_request;

    records_d = records;
    if (frame_start) begin
      if (phase_load) begin
        for (int n = 0; n < RECORDS; n++) begin
          records_d[n].valid = 1'b0;
        end
      end
      records_d = {records_d[RECORDS-2:0], new_record};
    end

    zero_pending_d = !frame_start && (zero_pending_q || zero_request);
  end

  // Deskews
  // A lane one word off at two phase 0s in a row flips its deskew in the
  // second of them.
  always_comb begin
    deskew_d = deskew;
    drift_seen_d = drift_seen_q;

    for (int l = 0; l < LANES; l++) begin
      drift[l] = lane_status_i[l].locked
                 && (lane_status_i[l].word == (deskew[l] ? PHASE_W'(0) : PHASE_W'(1)));

      if (phase_load) begin
        deskew_d[l] = lane_live[l] && (lane_status_i[l].word == PHASE_W'(1));
        drift_seen_d[l] = 1'b0;
      end else if (!run) begin
        drift_seen_d[l] = 1'b0;
      end else if (frame_start) begin
        deskew_d[l] = deskew[l] ^ (drift[l] && drift_seen_q[l]);
        drift_seen_d[l] = drift[l] && !drift_seen_q[l];
      end
    end
  end

  // View of the next cycle
  // Stages register their controls from this view, so it carries every
  // adjustment that the current view makes in the cycle itself. The next
  // state is always a legal encoding, and the fast-command decoder tells us
  // the effects due in the next cycle.
  logic run_next;

  always_comb begin
    run_next = !fcmd_next_i.resync && (state_d == SEQ_RUN);

    seq_next_o.run = run_next;
    seq_next_o.phase = fcmd_next_i.resync ? phase_count : phase_d;
    seq_next_o.records = records_d;
    for (int n = 0; n < RECORDS; n++) begin
      seq_next_o.records[n].valid = records_d[n].valid && run_next;
    end
    if (seq_next_o.phase == '0 && fcmd_next_i.frame_zero) begin
      seq_next_o.records[0].frame_zero = 1'b1;
    end
  end

  // Core registers
  bae_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(SEQ_ACQUIRE)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_bits),
      .mismatch_o(mismatch[0])
  );

  bae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (phase_d),
      .q_o       (phase_q),
      .mismatch_o(mismatch[1])
  );

  bae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_phase_counted (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (phase_count),
      .q_o       (phase_counted_q),
      .mismatch_o(mismatch[2])
  );

  bae_tmr_reg #(
      .WIDTH(1)
  ) u_miss (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (miss_d),
      .q_o       (miss_q),
      .mismatch_o(mismatch[3])
  );

  bae_tmr_reg #(
      .WIDTH(RECORDS_W)
  ) u_records (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (records_d),
      .q_o       (records_q),
      .mismatch_o(mismatch[4])
  );

  bae_tmr_reg #(
      .WIDTH(LANES)
  ) u_deskew (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (deskew_d),
      .q_o       (deskew_q),
      .mismatch_o(mismatch[5])
  );

  bae_tmr_reg #(
      .WIDTH(LANES)
  ) u_deskew_previous (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (deskew),
      .q_o       (deskew_previous_q),
      .mismatch_o(mismatch[6])
  );

  bae_tmr_reg #(
      .WIDTH(LANES)
  ) u_drift_seen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (drift_seen_d),
      .q_o       (drift_seen_q),
      .mismatch_o(mismatch[7])
  );

  bae_tmr_reg #(
      .WIDTH(1)
  ) u_zero_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (zero_pending_d),
      .q_o       (zero_pending_q),
      .mismatch_o(mismatch[8])
  );

  bae_tmr_reg #(
      .WIDTH(1)
  ) u_rephase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (rephase_d),
      .q_o       (rephase_q),
      .mismatch_o(mismatch[9])
  );

  // Configuration registers
  bae_tmr_reg #(
      .WIDTH(1)
  ) u_active_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_cfg_ni),
      .d_i       (active_bank_d),
      .q_o       (active_bank_q),
      .mismatch_o(mismatch[10])
  );

  bae_tmr_reg #(
      .WIDTH(1)
  ) u_swap_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_cfg_ni),
      .d_i       (swap_pending_d),
      .q_o       (swap_pending_q),
      .mismatch_o(mismatch[11])
  );

  // Outputs
  assign seq_o.run = run;
  assign seq_o.phase = phase;
  assign seq_o.records = records;
  assign deskew_o = deskew;
  assign active_bank_o = active_bank;
  assign swap_pending_o = swap_pending;
  assign rephase_o = rephase_q && !forced_acquire;
  assign upset_o = |mismatch;

  // Assertions
`ifdef BAE_ASSERTIONS_ON
  logic [RECORDS-1:0] record_valid;
  logic [RECORDS-1:0] record_bank;
  logic [RECORDS-1:0] record_valid_previous;
  logic [RECORDS-1:0] record_bank_previous;
  logic [RECORDS-1:0] records_appearing;
  logic [RECORDS-1:0] banks_changing;
  logic [RECORDS-2:0] records_not_shifted;

  always_comb begin
    for (int n = 0; n < RECORDS; n++) begin
      record_valid[n] = seq_o.records[n].valid;
      record_bank[n]  = seq_o.records[n].bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_previous <= '0;
      record_bank_previous  <= '0;
    end else begin
      record_valid_previous <= record_valid;
      record_bank_previous  <= record_bank;
    end
  end

  assign records_appearing = record_valid & ~record_valid_previous;
  assign banks_changing = (record_bank ^ record_bank_previous) & record_valid;
  assign records_not_shifted = record_valid[RECORDS-1:1] & ~record_valid_previous[RECORDS-2:0];
`endif

  `BAE_ASSERT_INIT(a_records_cover_output,
                   RECORDS * WORDS_PER_FRAME > OUTPUT_START + WORDS_PER_FRAME - 1)
  `BAE_ASSERT_INIT(a_in_use_records, IN_USE_RECORDS <= RECORDS)

  `BAE_ASSERT(a_phase_counts, !phase_load |=> seq_o.phase == $past(phase_count), clk_i, rst_ni)
  `BAE_ASSERT(a_phase_loads_zero, phase_load |=> seq_o.phase == '0 || fcmd_i.resync, clk_i, rst_ni)
  `BAE_ASSERT(a_load_needs_marker, phase_load |-> marker, clk_i, rst_ni)
  `BAE_ASSERT(a_records_hold_between_starts,
              seq_o.phase != '0 |-> records_appearing == '0 && banks_changing == '0, clk_i, rst_ni)
  `BAE_ASSERT(a_records_shift_at_start, seq_o.phase == '0 |-> records_not_shifted == '0, clk_i,
              rst_ni)
  `BAE_ASSERT(a_new_record_follows_state,
              seq_o.phase == '0 |-> seq_o.records[0].valid == seq_o.run, clk_i, rst_ni)
  `BAE_ASSERT(a_no_frames_in_acquire, !seq_o.run |-> record_valid == '0, clk_i, rst_ni)
  `BAE_ASSERT(
      a_rephase_leaves_one_frame,
      rephase_o |-> seq_o.phase == '0 && record_valid == RECORDS'(1) && seq_o.records[0].frame_zero,
      clk_i, rst_ni)
  `BAE_ASSERT(a_illegal_state_recovers,
              illegal_state |=> state_q == SEQ_ACQUIRE || (state_q == SEQ_RUN && phase_q == '0),
              clk_i, rst_ni)
  `BAE_ASSERT(a_next_view_holds, 1'b1 |=> illegal_state || seq_o == $past(seq_next_o), clk_i,
              rst_ni)
  `BAE_ASSERT(a_resync_ignores_marker,
              1'b1 |=> !fcmd_i.resync || seq_o.phase == $past(phase_count), clk_i, rst_ni)
  `BAE_ASSERT(a_deskew_changes_at_start, deskew_o != $past(deskew_o) |-> seq_o.phase == '0, clk_i,
              rst_ni)
  `BAE_ASSERT(a_swap_at_start, active_bank_o != $past(active_bank_o) |-> seq_o.phase == '0, clk_i,
              rst_ni && rst_cfg_ni)
  `BAE_ASSERT(a_active_bank_in_use, bank_in_use_o[active_bank_o], clk_i, rst_cfg_ni)

endmodule
