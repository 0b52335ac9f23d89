`include "bae_assert.svh"

// Link receiver. A triplicated next-word count follows each frame from its
// start of frame, with 0 meaning no frame, and a frame ends with its word 7,
// with a cycle without valid or with a new start of frame. The cycle after a
// frame ends we hand its end record to the sequencer. Each word loads its
// slice of the frame into registers behind its own clock gate, and the CRC-8
// runs over every word, so the residue of a good frame is 0 after word 7.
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

    control_d.frame_end.valid      = frame_cut || frame_complete;
    control_d.frame_end.cut        = frame_cut;
    control_d.frame_end.last_word  = control_q.next_word;
    control_d.frame_end.bank       = control_q.bank;
    control_d.frame_end.sync_error = control_q.sync_error;

    control_d.stray                = !in_frame && link_valid_i && !link_sof_i;
  end

  bae_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(upset_o)
  );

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

  for (genvar k = 0; k < WORDS; k++) begin : g_word
    localparam int unsigned FIRST = (k * LINK_W > FRAME_COUNTER_BIT) ? k * LINK_W :
        FRAME_COUNTER_BIT;
    localparam int unsigned LAST = ((k + 1) * LINK_W < FRAME_CRC_BIT) ? (k + 1) * LINK_W - 1 :
        FRAME_CRC_BIT - 1;
    localparam int unsigned BITS = LAST - FIRST + 1;

    logic [BITS-1:0] slice_d;
    logic [BITS-1:0] slice_q;
    logic            word_clock;

    always_comb begin
      for (int i = 0; i < BITS; i++) begin
        slice_d[i] = link_word_i[word_bit(FIRST+i)];
      end
    end

    bae_clock_gate u_gate (
        .clk_i   (clk_i),
        .enable_i(word_load[k]),
        .gclk_o  (word_clock)
    );

    always_ff @(posedge word_clock or negedge rst_ni) begin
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

  // Lane-error flag, from word 0
  logic lane_error_q;
  logic flag_clock;

  bae_clock_gate u_flag_gate (
      .clk_i   (clk_i),
      .enable_i(start),
      .gclk_o  (flag_clock)
  );

  always_ff @(posedge flag_clock or negedge rst_ni) begin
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
  `BAE_ASSERT(EndAfterFrame, frame_end_o.valid |-> $past(in_frame), clk_i, rst_ni)
  `BAE_ASSERT(CompleteAtLastWord,
              frame_end_o.valid && !frame_end_o.cut |-> frame_end_o.last_word == FINAL_WORD, clk_i,
              rst_ni)
  `BAE_ASSERT(StrayOutsideFrame, stray_o |-> !$past(in_frame) && $past(link_valid_i), clk_i, rst_ni)
  `BAE_ASSERT(WordCountSteps, in_frame && control_q.next_word != WORD_INDEX_W'(1) |-> $past
                              (control_q.next_word) == control_q.next_word - 1'b1, clk_i, rst_ni)
  `BAE_ASSERT(OneWordLoad, $onehot0(word_load), clk_i, rst_ni)

endmodule
