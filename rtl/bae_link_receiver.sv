`include "bae_assert.svh"

// Link receiver. A triplicated next-word count follows each frame from its
// start of frame, with 0 meaning no frame, and a frame ends with its word 7,
// with a cycle without valid or with a new start of frame. The cycle after a
// frame ends we hand its end record to the sequencer. Each word loads its
// slice of the frame into registers behind its own clock gate, and the CRC-8
// runs over every word, so the residue of a good frame is 0 after word 7.
//
// The count and the end record's valid bit change in most cycles and have
// plain copies. The rest of the control (the frame's bank and sync flag, the
// end record's other fields, which hold between frame ends, and the stray
// flag) is clocked on change.
module bae_link_receiver
  import bae_classifier_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  bae_pkg::bae_link_word_t link_word_i,
    input  logic                    link_sof_i,
    input  logic                    link_valid_i,
    output bae_frame_end_t          frame_end_o,
    output bae_frame_data_t         frame_data_o,
    output bae_receiving_t          receiving_o,
    output logic                    stray_o,
    output logic                    upset_o
);

  localparam int unsigned WORDS = bae_pkg::WORDS_PER_FRAME;
  localparam int unsigned LINK_W = bae_pkg::LINK_W;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned PAYLOAD_BITS = FRAME_CRC_BIT - FRAME_COUNTER_BIT;
  localparam logic [WORD_INDEX_W-1:0] IDLE = '0;
  localparam logic [WORD_INDEX_W-1:0] FINAL_WORD = WORD_INDEX_W'(LAST_WORD);

  typedef struct packed {
    logic [WORD_INDEX_W-1:0] next_word;
    logic                    bank;
    logic                    sync_error;
    bae_frame_end_t          frame_end;
    logic                    stray;
  } control_t;

  typedef struct packed {
    logic [WORD_INDEX_W-1:0] next_word;
    logic                    end_valid;
  } count_t;

  typedef struct packed {
    logic                    bank;
    logic                    sync_error;
    logic                    end_cut;
    logic [WORD_INDEX_W-1:0] end_last_word;
    logic                    end_bank;
    logic                    end_sync_error;
    logic                    stray;
  } frame_t;

  // Word bit that carries frame string bit
  function automatic int unsigned word_bit(input int unsigned string_bit);
    return LINK_W - 1 - string_bit % LINK_W;
  endfunction

  // Voted control
  control_t control_d;
  control_t control_q;
  logic     in_frame;
  logic     start;
  logic     word_taken;
  logic     frame_cut;
  logic     frame_complete;

  assign in_frame       = control_q.next_word != IDLE;
  assign start          = link_sof_i && link_valid_i;
  assign word_taken     = in_frame && link_valid_i && !link_sof_i;
  assign frame_cut      = in_frame && !word_taken;
  assign frame_complete = word_taken && control_q.next_word == FINAL_WORD;

  always_comb begin
    control_d = control_q;

    if (start) begin
      control_d.next_word  = WORD_INDEX_W'(1);
      control_d.bank       = link_word_i[word_bit(FRAME_BANK_BIT)];
      control_d.sync_error = link_word_i[LINK_W-1-:4] != bae_pkg::FRAME_SYNC;
    end else if (word_taken && !frame_complete) begin
      control_d.next_word = control_q.next_word + 1'b1;
    end else begin
      control_d.next_word = IDLE;
    end

    control_d.frame_end.valid = frame_cut || frame_complete;
    if (frame_cut || frame_complete) begin
      control_d.frame_end.cut        = frame_cut;
      control_d.frame_end.last_word  = control_q.next_word;
      control_d.frame_end.bank       = control_q.bank;
      control_d.frame_end.sync_error = control_q.sync_error;
    end

    control_d.stray = !in_frame && link_valid_i && !link_sof_i;
  end

  // Control groups
  count_t count_d;
  count_t count_q;
  frame_t frame_d;
  frame_t frame_q;
  logic   count_upset;
  logic   frame_upset;

  always_comb begin
    count_d.next_word              = control_d.next_word;
    count_d.end_valid              = control_d.frame_end.valid;
    frame_d.bank                   = control_d.bank;
    frame_d.sync_error             = control_d.sync_error;
    frame_d.end_cut                = control_d.frame_end.cut;
    frame_d.end_last_word          = control_d.frame_end.last_word;
    frame_d.end_bank               = control_d.frame_end.bank;
    frame_d.end_sync_error         = control_d.frame_end.sync_error;
    frame_d.stray                  = control_d.stray;

    control_q.next_word            = count_q.next_word;
    control_q.bank                 = frame_q.bank;
    control_q.sync_error           = frame_q.sync_error;
    control_q.frame_end.valid      = count_q.end_valid;
    control_q.frame_end.cut        = frame_q.end_cut;
    control_q.frame_end.last_word  = frame_q.end_last_word;
    control_q.frame_end.bank       = frame_q.end_bank;
    control_q.frame_end.sync_error = frame_q.end_sync_error;
    control_q.stray                = frame_q.stray;
  end

  bae_tmr_reg #(
      .WIDTH($bits(count_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (count_d),
      .q_o       (count_q),
      .mismatch_o(count_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(frame_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frame_d),
      .q_o       (frame_q),
      .mismatch_o(frame_upset)
  );

  assign upset_o = count_upset || frame_upset;

  // Word loads
  logic [WORDS-1:0] word_load;

  always_comb begin
    word_load = '0;
    word_load[0] = start;
    for (int k = 1; k < WORDS; k++) begin
      word_load[k] = word_taken && control_q.next_word == WORD_INDEX_W'(k);
    end
  end

  // Payload registers, counter and features in frame string order, each word
  // loading the part of the payload it carries
  logic [PAYLOAD_BITS-1:0] payload;
  logic [       WORDS-1:0] word_clock;

  for (genvar k = 0; k < WORDS; k++) begin : g_word
    localparam int unsigned FIRST = (k * LINK_W > FRAME_COUNTER_BIT) ? k * LINK_W :
        FRAME_COUNTER_BIT;
    localparam int unsigned LAST = ((k + 1) * LINK_W < FRAME_CRC_BIT) ? (k + 1) * LINK_W - 1 :
        FRAME_CRC_BIT - 1;
    localparam int unsigned BITS = LAST - FIRST + 1;

    logic [BITS-1:0] slice_d;
    logic [BITS-1:0] slice_q;

    always_comb begin
      for (int i = 0; i < BITS; i++) begin
        slice_d[i] = link_word_i[word_bit(FIRST+i)];
      end
    end

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(word_load[k]),
        .gclk_o  (word_clock[k])
    );

    always_ff @(posedge word_clock[k] or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_q <= '0;
      end else begin
        slice_q <= slice_d;
      end
    end

    always_comb begin
      for (int i = 0; i < BITS; i++) begin
        payload[FIRST-FRAME_COUNTER_BIT+i] = slice_q[i];
      end
    end
  end

  // Lane-error flag, from word 0 on its gate
  logic lane_error_q;

  always_ff @(posedge word_clock[0] or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_error_q <= 1'b0;
    end else begin
      lane_error_q <= link_word_i[word_bit(FRAME_LANE_ERROR_BIT)];
    end
  end

  // CRC over every word of the frame, the CRC byte included
  logic [CRC_W-1:0] crc_d;
  logic [CRC_W-1:0] crc_q;
  logic             crc_clock;

  always_comb begin
    crc_d = start ? '0 : crc_q;
    for (int b = LINK_W - 1; b >= 0; b--) begin
      crc_d = bae_pkg::crc8_update(crc_d, link_word_i[b]);
    end
  end

  bae_clock_gate u_crc_gate (
      .clk_i   (clk_i),
      .enable_i(start || word_taken),
      .gclk_o  (crc_clock)
  );

  always_ff @(posedge crc_clock or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else begin
      crc_q <= crc_d;
    end
  end

  // Outputs
  always_comb begin
    for (int i = 0; i < COUNTER_W; i++) begin
      frame_data_o.counter[COUNTER_W-1-i] = payload[i];
    end
    for (int f = 0; f < FEATURES; f++) begin
      for (int i = 0; i < FEATURE_W; i++) begin
        frame_data_o.feature[f][FEATURE_W-1-i] =
            payload[FRAME_FEATURE_BIT-FRAME_COUNTER_BIT+FEATURE_W*f+i];
      end
    end
    frame_data_o.lane_error = lane_error_q;
    frame_data_o.crc_ok     = crc_q == '0;
  end

  assign frame_end_o        = control_q.frame_end;
  assign receiving_o.active = in_frame;
  assign receiving_o.bank   = control_q.bank;
  assign stray_o            = control_q.stray;

  // Assertions
  `BAE_ASSERT(a_end_after_frame, frame_end_o.valid |-> $past(in_frame), clk_i, rst_ni)
  `BAE_ASSERT(a_complete_at_last_word,
              frame_end_o.valid && !frame_end_o.cut |-> frame_end_o.last_word == FINAL_WORD, clk_i,
              rst_ni)
  `BAE_ASSERT(a_stray_outside_frame, stray_o |-> !$past(in_frame) && $past(link_valid_i), clk_i,
              rst_ni)
  `BAE_ASSERT(a_word_count_steps, in_frame && control_q.next_word != WORD_INDEX_W'(1) |-> $past
                                  (control_q.next_word) == control_q.next_word - 1'b1, clk_i,
              rst_ni)
  `BAE_ASSERT(a_one_word_load, $onehot0(word_load), clk_i, rst_ni)

endmodule
