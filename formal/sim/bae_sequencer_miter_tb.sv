// Random test of the sequencer miter, one copy of every voted register upset
module bae_sequencer_miter_tb;
  import bae_pkg::*;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned COPY_CYCLES = 1000;
  localparam int unsigned POWER_UP_CYCLES = 4;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b1;
  logic                         rst_cfg_n = 1'b1;
  logic                         powering_up = 1'b1;
  bae_lane_status_t [LANES-1:0] lane_status;
  bae_config_t                  config_value;
  bae_fcmd_t                    fcmd;
  bae_fcmd_t                    fcmd_next;
  logic                         swap_request;
  int unsigned                  upset_copy;
  int unsigned                  slot;
  int unsigned                  lane_offset        [LANES];
  int unsigned                  rephases;
  int unsigned                  frames;
  int unsigned                  upsets_seen;

  bae_sequencer_miter u_check (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rst_cfg_ni    (rst_cfg_n),
      .lane_status_i (lane_status),
      .config_i      (config_value),
      .fcmd_i        (fcmd),
      .fcmd_next_i   (fcmd_next),
      .swap_request_i(swap_request)
  );

  always #5 clk = !clk;

  // Copy k of every voted register in the upset sequencer
  `define BAE_UPSET(register) \
    case (upset_copy) \
      0: u_check.u_faulty.register.g_copy[0].u_copy.q_q = \
          $bits(u_check.u_faulty.register.q_o)'({$urandom, $urandom}); \
      1: u_check.u_faulty.register.g_copy[1].u_copy.q_q = \
          $bits(u_check.u_faulty.register.q_o)'({$urandom, $urandom}); \
      default: u_check.u_faulty.register.g_copy[2].u_copy.q_q = \
          $bits(u_check.u_faulty.register.q_o)'({$urandom, $urandom}); \
    endcase

  always @(negedge clk) begin
    if (!powering_up) begin
      `BAE_UPSET(u_state)
      `BAE_UPSET(u_phase)
      `BAE_UPSET(u_phase_counted)
      `BAE_UPSET(u_miss)
      `BAE_UPSET(u_records)
      `BAE_UPSET(u_deskew)
      `BAE_UPSET(u_deskew_previous)
      `BAE_UPSET(u_drift_seen)
      `BAE_UPSET(u_zero_pending)
      `BAE_UPSET(u_rephase)
      `BAE_UPSET(u_active_bank)
      `BAE_UPSET(u_swap_pending)
    end
  end

  // Lanes that mostly keep their word count, with an occasional jump
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_status[l].locked = 1'b1;
      lane_status[l].word   = PHASE_W'(slot + lane_offset[l]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_check.reference.rephase) begin
      rephases++;
    end
    if (rst_n && u_check.reference.seq.run && u_check.reference.seq.phase == '0) begin
      frames++;
    end
    if (u_check.faulty_upset) begin
      upsets_seen++;
    end
  end

  initial begin
    // Power-up from a random state with both resets high. They fall only
    // after a few cycles, so that every flop sees a falling reset edge.
    $assertoff(0, u_check);
    repeat (POWER_UP_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b0;
    rst_cfg_n = 1'b0;
    powering_up = 1'b0;
    #1 $asserton(0, u_check);

    upset_copy = 0;
    slot = 0;
    rephases = 0;
    frames = 0;
    upsets_seen = 0;
    config_value = '0;
    config_value.lane_enable = '1;
    fcmd = '0;
    fcmd_next = '0;
    swap_request = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_offset[l] = 0;
    end
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      upset_copy = (cycle / COPY_CYCLES) % 3;
      rst_n = ($urandom_range(499) != 0);
      rst_cfg_n = ($urandom_range(1999) != 0);
      slot++;
      if ($urandom_range(199) == 0) begin
        lane_offset[$urandom_range(LANES-1)] = $urandom_range(7);
      end
      if ($urandom_range(99) == 0) begin
        config_value.lane_enable = LANES'($urandom);
      end
      fcmd = fcmd_next;
      fcmd_next.resync = ($urandom_range(299) == 0);
      fcmd_next.frame_zero = ($urandom_range(99) == 0);
      swap_request = ($urandom_range(49) == 0);
    end

    $display("bae_sequencer_miter_tb: %0d cycles, %0d frames, %0d re-phases, %0d upset cycles",
             CYCLES, frames, rephases, upsets_seen);
    if (frames < CYCLES / 16 || rephases == 0 || upsets_seen < CYCLES / 2) begin
      $error("too few frames, re-phases or upsets to exercise the miter");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
