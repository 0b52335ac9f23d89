// Classifier top level with history registers for frame starts and resets
module bae_classifier_latency
  import bae_classifier_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input bae_pkg::bae_link_word_t       link_word_i,
    input logic                          link_sof_i,
    input logic                          link_valid_i,
    input logic                          scl_i,
    input logic                          sda_i,
    input logic                    [6:0] i2c_address_i
);

  localparam int unsigned LINK_W = bae_pkg::LINK_W;

  // Reset synchronizer stages between rst_ni and the units
  localparam int unsigned RESET_STAGES = 2;

  bae_decision_t decision;
  logic          sda_oe;

  bae_classifier u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_word_i  (link_word_i),
      .link_sof_i   (link_sof_i),
      .link_valid_i (link_valid_i),
      .decision_o   (decision),
      .scl_i        (scl_i),
      .sda_i        (sda_i),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(i2c_address_i)
  );

  // History. A start of frame at the port in cycle S is accepted when rst_ni
  // is high in cycles S - 2 to S, and it is decided in S + 12 unless rst_ni
  // falls in between.
  localparam int unsigned HISTORY = START_TO_DECISION;

  logic                                         start;
  logic [                          HISTORY-1:0] start_q;
  logic [                          HISTORY-1:0] bank_q;
  logic [             HISTORY+RESET_STAGES-1:0] reset_free_q;
  logic                                         expected_valid;
  logic                                         expected_bank;
  logic                                         timing_ok;
  logic                                         fields_ok;

  assign start = link_sof_i && link_valid_i;

  always_ff @(posedge clk_i) begin
    start_q      <= {start_q[HISTORY-2:0], start};
    bank_q       <= {bank_q[HISTORY-2:0], link_word_i[LINK_W-1-FRAME_BANK_BIT]};
    reset_free_q <= {reset_free_q[HISTORY+RESET_STAGES-2:0], rst_ni};
  end

  assign expected_valid = start_q[HISTORY-1] && rst_ni && &reset_free_q;
  assign expected_bank = bank_q[HISTORY-1];

  assign timing_ok = decision.valid == expected_valid;

  // A decision in error carries nothing but its valid and error bits, a good
  // one the bank of its header, and a cycle without a decision is all zero
  always_comb begin
    fields_ok = 1'b1;
    if (!decision.valid) begin
      fields_ok = decision == '0;
    end else if (decision.error) begin
      fields_ok = !decision.trigger && !decision.lane_error && !decision.bank
               && decision.score == '0 && decision.counter == '0;
    end else begin
      fields_ok = decision.bank == expected_bank;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle, any reset pattern afterwards
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (reset_free_q == '0);
    end
  end

  always_comb begin
    a_decision_timing : assert (timing_ok);
    a_decision_fields : assert (fields_ok);
  end

  // A good frame and a cut one, back to back after reset
  logic good_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (decision.valid && !decision.error) begin
      good_seen_q <= 1'b1;
    end
  end

  always_comb begin
    c_good_then_cut : cover (good_seen_q && decision.valid && u_dut.token.cut);
  end
`else
  a_decision_timing :
  assert property (@(posedge clk_i) start_q[HISTORY-1] && &reset_free_q && rst_ni |-> decision.valid);
  a_no_extra_decision : assert property (@(posedge clk_i) decision.valid |-> expected_valid);
  a_decision_fields : assert property (@(posedge clk_i) fields_ok);
`endif

endmodule
