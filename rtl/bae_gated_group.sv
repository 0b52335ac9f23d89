`include "bae_assert.svh"

// Pipeline register group of the MAC array behind a clock gate of its own. The gate's enable lines
// are a triplicated register loaded every cycle from the decode of the sequencer's next view, and
// the gate opens when any voted line is set and condition_i holds. With ENABLE_W at 0 there is no
// enable register, and the gate follows condition_i alone, which the owner then builds from voted
// controls and live flags. With LIVE_FLAG set, a plain flop clocked every cycle says whether the
// group was loaded in the previous cycle, so the stage below can read a skipped group as zero.
module bae_gated_group #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned ENABLE_W = 1,
    parameter int unsigned LINES = (ENABLE_W > 0) ? ENABLE_W : 1,
    parameter logic [LINES-1:0] ENABLE_RESET = '0,
    parameter bit LIVE_FLAG = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Not read without an enable register
    // verilator lint_off UNUSEDSIGNAL
    input  logic [LINES-1:0] enable_d_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             condition_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic [LINES-1:0] enable_o,
    output logic             live_o,
    output logic             mismatch_o
);

  logic             load;
  logic             gated_clk;
  logic [WIDTH-1:0] group_q;

  if (ENABLE_W > 0) begin : g_enable
    bae_tmr_reg #(
        .WIDTH      (ENABLE_W),
        .RESET_VALUE(ENABLE_RESET)
    ) u_enable (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (enable_d_i),
        .q_o       (enable_o),
        .mismatch_o(mismatch_o)
    );
  end else begin : g_condition
    assign enable_o   = '1;
    assign mismatch_o = 1'b0;
  end

  assign load = (|enable_o) && condition_i;

  bae_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(load),
      .gclk_o  (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= d_i;
    end
  end

  assign q_o = group_q;

  // Live flag, datapath like the group it marks
  if (LIVE_FLAG) begin : g_live
    logic live_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= 1'b0;
      end else begin
        live_q <= load;
      end
    end

    assign live_o = live_q;
  end else begin : g_no_live
    assign live_o = 1'b0;
  end

  // Assertions
  `BAE_ASSERT_INIT(a_group_small, WIDTH <= 256)

  `BAE_ASSERT(a_held_when_closed, !load |=> $stable(q_o), clk_i, rst_ni)

endmodule
