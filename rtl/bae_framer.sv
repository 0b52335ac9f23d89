`include "bae_assert.svh"

// Output framer. Once a frame's latents are ready we build header, frame
// counter, latents and CRC-8 in one cycle and park the result in one of three
// buffer entries, written in turn. The entry due next is always the oldest
// one, and it is copied into the output register in the cycle before word 0
// is due. If the frame's record is still valid then and the sequencer is in
// RUN, a TMR word counter starts and picks one word of the output register in
// each of the next eight cycles, so a started frame is never cut short.
module bae_framer
  import bae_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  bae_seq_t                     seq_next_i,
    input  logic                         run_i,
    input  bae_latent_t    [LATENTS-1:0] latent_i,
    input  logic                         frame_lane_error_i,
    output bae_link_word_t               link_word_o,
    output logic                         link_sof_o,
    output logic                         link_valid_o,
    output logic                         upset_o
);

  localparam int unsigned TMR_REGISTERS = 4;
  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned BODY_BITS = FRAME_BITS - CRC_W;
  localparam int unsigned LATENT_BITS = LATENT_W * LATENTS;
  localparam int unsigned BUFFER_ENTRIES = 3;
  localparam int unsigned POINTER_W = 2;
  localparam logic [PHASE_W-1:0] LAST_WORD = PHASE_W'(WORDS_PER_FRAME - 1);
  localparam int unsigned CONTROL_GROUPS = 4;

  // Schedule, in cycles after the frame's phase 0
  localparam int unsigned LANE_ERROR_CAPTURE = OPERAND_START + WORDS_PER_FRAME - 1;
  localparam int unsigned ASSEMBLY = FRAME_READY - 1;
  localparam int unsigned LANE_ERROR_HOLD = LANE_ERROR_CAPTURE + WORDS_PER_FRAME;
  localparam int unsigned WORD0 = LATENCY + LAST_WORD_TO_PHASE0;
  localparam int unsigned SEND_DECISION = WORD0 - 1;
  // Assembly slots from a frame's write up to its send decision, each of which
  // moves the pointer once
  localparam int unsigned SEND_LAG = (SEND_DECISION - ASSEMBLY + WORDS_PER_FRAME - 1) / WORDS_PER_FRAME;

  // Voted state
  logic [POINTER_W-1:0] pointer_q;
  logic sending_q;
  logic [PHASE_W-1:0] word_q;
  logic [COUNTER_W-1:0] counter_q;

  // Next state
  logic [POINTER_W-1:0] pointer_d;
  logic [POINTER_W-1:0] send_pointer;
  logic sending_d;
  logic [PHASE_W-1:0] word_d;
  logic [COUNTER_W-1:0] counter_d;

  // Stage controls of this cycle
  logic flag_capture;
  logic assembly_slot;
  logic frame_write;
  logic assembly_bank;
  logic assembly_zero;
  logic [BUFFER_ENTRIES-1:0] entry_write;
  logic send;

  // Assembly
  logic lane_error_q;
  logic flag_hold;
  logic lane_error_hold_q;
  logic [COUNTER_W-1:0] counter_value;
  bae_frame_header_t header;
  logic [BODY_BITS-1:0] body;
  logic [CRC_W-1:0] crc;
  logic [FRAME_BITS-1:0] frame;

  // Buffer and output
  logic [BUFFER_ENTRIES-1:0][FRAME_BITS-1:0] entry;
  logic start;
  logic output_clock;
  logic [WORDS_PER_FRAME-1:0][LINK_W-1:0] output_q;

  logic [TMR_REGISTERS-1:0] mismatch;
  logic [CONTROL_GROUPS-1:0] control_mismatch;

  // Stage decode
  // Each decode takes a whole view and reads only the fields of its stage.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic stage_start(input bae_seq_t view, input int unsigned stage);
    return (stage_step(view, stage) == '0) && stage_record(view, stage).valid;
  endfunction

  // Slot, write, bank and frame-zero flag of the assembly stage
  function automatic logic [3:0] assembly_controls(input bae_seq_t view);
    logic slot;
    bae_record_t record;
    slot   = stage_step(view, ASSEMBLY) == '0;
    record = stage_record(view, ASSEMBLY);
    return {slot, slot && record.valid, record.bank, record.frame_zero};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane-error flag
  // The flag is taken in the last cycle it is valid, because the next frame's
  // flag replaces it eight cycles later, after this frame has been assembled.
  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_start(SEQ_RESET_VIEW, LANE_ERROR_CAPTURE))
  ) u_flag_strobe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_start(seq_next_i, LANE_ERROR_CAPTURE)),
      .q_o       (flag_capture),
      .mismatch_o(control_mismatch[0])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_error_q <= 1'b0;
    end else if (flag_capture) begin
      lane_error_q <= frame_lane_error_i;
    end
  end

  // The assembly comes more than eight cycles after the capture, so the flag
  // moves into a second flop in the last cycle before the next frame's capture.
  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_start(SEQ_RESET_VIEW, LANE_ERROR_HOLD))
  ) u_flag_hold_strobe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_start(seq_next_i, LANE_ERROR_HOLD)),
      .q_o       (flag_hold),
      .mismatch_o(control_mismatch[3])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_error_hold_q <= 1'b0;
    end else if (flag_hold) begin
      lane_error_hold_q <= lane_error_q;
    end
  end

  // Frame assembly
  bae_tmr_reg #(
      .WIDTH      (4),
      .RESET_VALUE(assembly_controls(SEQ_RESET_VIEW))
  ) u_assembly (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (assembly_controls(seq_next_i)),
      .q_o       ({assembly_slot, frame_write, assembly_bank, assembly_zero}),
      .mismatch_o(control_mismatch[1])
  );

  always_comb begin
    counter_value = assembly_zero ? '0 : counter_q + 1'b1;
    counter_d = frame_write ? counter_value : counter_q;

    header = '{
        sync: FRAME_SYNC,
        bank: assembly_bank,
        lane_error: lane_error_hold_q,
        reserved: '0
    };
    body = {header, counter_value, LATENT_BITS'(0)};
    for (int l = 0; l < LATENTS; l++) begin
      body[(LATENTS-1-l)*LATENT_W+:LATENT_W] = latent_i[l];
    end

    crc = '0;
    for (int b = BODY_BITS - 1; b >= 0; b--) begin
      crc = crc8_update(crc, body[b]);
    end
    frame = {body, crc};
  end

  // Buffer entries
  // Every frame slot moves the pointer, written or not, so the frame due at the
  // send decision sits SEND_LAG entries behind the pointer.
  always_comb begin
    pointer_d = pointer_q;
    if (pointer_q >= POINTER_W'(BUFFER_ENTRIES)) begin
      pointer_d = '0;
    end else if (assembly_slot) begin
      pointer_d = (pointer_q == POINTER_W'(BUFFER_ENTRIES - 1)) ? '0 : pointer_q + 1'b1;
    end
  end

  for (genvar i = 0; i < BUFFER_ENTRIES; i++) begin : g_entry
    logic write_clock;
    logic [FRAME_BITS-1:0] frame_q;

    assign entry_write[i] = frame_write && (pointer_q == POINTER_W'(i));

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(entry_write[i]),
        .gclk_o  (write_clock)
    );

    always_ff @(posedge write_clock) begin
      frame_q <= frame;
    end

    assign entry[i] = frame_q;
  end

  // Send decision and word counter
  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_start(SEQ_RESET_VIEW, SEND_DECISION))
  ) u_send_strobe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_start(seq_next_i, SEND_DECISION)),
      .q_o       (send),
      .mismatch_o(control_mismatch[2])
  );

  always_comb begin
    start = send && run_i && (!sending_q || word_q == LAST_WORD);

    if (start) begin
      sending_d = 1'b1;
      word_d = '0;
    end else if (sending_q && word_q != LAST_WORD) begin
      sending_d = 1'b1;
      word_d = word_q + 1'b1;
    end else begin
      sending_d = 1'b0;
      word_d = '0;
    end
  end

  // Output register
  // The entry is copied at every send decision, also at one that the RUN
  // flag then stops. Nothing is lost, because at a send decision no frame is
  // being sent except in its last word, and the link shows the idle word
  // while sending_q is low.
  assign send_pointer = POINTER_W'((int'(pointer_q) + BUFFER_ENTRIES - SEND_LAG % BUFFER_ENTRIES) %
                                   BUFFER_ENTRIES);

  bae_clock_gate u_output_gate (
      .clk_i   (clk_i),
      .enable_i(send),
      .gclk_o  (output_clock)
  );

  always_ff @(posedge output_clock) begin
    output_q <= entry[send_pointer];
  end

  // Control registers
  bae_tmr_reg #(
      .WIDTH(POINTER_W)
  ) u_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .mismatch_o(mismatch[0])
  );

  bae_tmr_reg #(
      .WIDTH(1)
  ) u_sending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (sending_d),
      .q_o       (sending_q),
      .mismatch_o(mismatch[1])
  );

  bae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_word (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (word_d),
      .q_o       (word_q),
      .mismatch_o(mismatch[2])
  );

  bae_tmr_reg #(
      .WIDTH          (COUNTER_W),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (counter_d),
      .q_o       (counter_q),
      .mismatch_o(mismatch[3])
  );

  // Outputs
  assign link_word_o = sending_q ? output_q[LAST_WORD-word_q] : IDLE_WORD;
  assign link_sof_o = sending_q && (word_q == '0);
  assign link_valid_o = sending_q;
  assign upset_o = (|mismatch) | (|control_mismatch);

  // Assertions
`ifdef BAE_ASSERTIONS_ON
  localparam logic [PHASE_W-1:0] SEND_PHASE = PHASE_W'(SEND_DECISION % WORDS_PER_FRAME);
`endif

  `BAE_ASSERT_INIT(a_link_words_fill_frame, LINK_W * WORDS_PER_FRAME == FRAME_BITS)
  `BAE_ASSERT_INIT(a_word0_at_output_start, WORD0 == OUTPUT_START)
  `BAE_ASSERT_INIT(a_latents_before_assembly, LATENT_READY == ASSEMBLY)
  `BAE_ASSERT_INIT(a_buffer_depth, SEND_LAG >= 1 && SEND_LAG <= BUFFER_ENTRIES)
  `BAE_ASSERT_INIT(a_flag_before_assembly,
                   LANE_ERROR_HOLD < ASSEMBLY && ASSEMBLY - LANE_ERROR_HOLD < WORDS_PER_FRAME)
  `BAE_ASSERT_INIT(a_send_record_kept, SEND_DECISION / WORDS_PER_FRAME < RECORDS)

  `BAE_ASSERT(a_frame_completes, sending_q && word_q != LAST_WORD |=> sending_q, clk_i, rst_ni)
  `BAE_ASSERT(a_words_in_order,
              sending_q && word_q != LAST_WORD |=> word_q == $past(word_q) + 1'b1, clk_i, rst_ni)
  `BAE_ASSERT(a_no_overlap, send |-> !sending_q || word_q == LAST_WORD, clk_i, rst_ni)
  `BAE_ASSERT(a_start_in_run, start |-> run_i, clk_i, rst_ni)
  `BAE_ASSERT(a_fixed_latency, link_sof_o |-> $past(send && run_i), clk_i, rst_ni)
  `BAE_ASSERT(a_send_at_phase, send |-> $past(seq_next_i.phase) == SEND_PHASE, clk_i, rst_ni)
  `BAE_ASSERT(a_output_held, sending_q && word_q != LAST_WORD |=> $stable(output_q), clk_i, rst_ni)
  `BAE_ASSERT(a_idle_between_frames, !link_valid_o |-> link_word_o == IDLE_WORD && !link_sof_o,
              clk_i, rst_ni)
  `BAE_ASSERT(a_pointer_legal, pointer_q < POINTER_W'(BUFFER_ENTRIES), clk_i, rst_ni)
  `BAE_ASSERT(a_outputs_known, !$isunknown({link_sof_o, link_valid_o}), clk_i, rst_ni)

endmodule
