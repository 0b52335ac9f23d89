// Random test of the top-level latency properties with resyncs, re-phases and resets
module bae_latency_check_tb;
  import bae_pkg::*;

  localparam int unsigned CYCLES = 12000;
  localparam int unsigned WARM_UP = 4;

  // rst_n stays high after power-up until both reset synchronizers have
  // released, which a random fast RESET count can delay by up to 17 cycles
  localparam int unsigned POWER_UP_CYCLES = 4;
  localparam int unsigned POWER_UP_LIMIT = 40;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic [LANES-1:0][LANE_WORD_W-1:0] lane_word;
  logic                              fcmd = 1'b0;

  bae_latency_check u_check (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lane_word_i  (lane_word),
      .fcmd_i       (fcmd),
      .scl_i        (1'b1),
      .sda_i        (1'b1),
      .i2c_address_i(7'h2A)
  );

  always #5 clk = !clk;

  // Deserializer: each lane's bit stream is its frame words back to back, cut
  // into raw words at a bit offset of the lane's own
  logic [LANES-1:0][    PHASE_W-1:0] word_index;
  logic [LANES-1:0][   OFFSET_W-1:0] bit_offset;
  logic [LANES-1:0][LANE_WORD_W-1:0] previous_word;

  function automatic logic [LANE_WORD_W-1:0] frame_word(input logic [PHASE_W-1:0] index);
    logic [3:0] header;
    header = (index == '0) ? HEADER_START : HEADER_NEXT;
    return {header, 4'($urandom), 24'($urandom)};
  endfunction

  task automatic next_lane_words();
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_WORD_W-1:0] word;
      word = frame_word(word_index[l]);

      // Noise on a few headers, and now and then a lost word or a bit slip
      if ($urandom_range(299) == 0) begin
        word[LANE_WORD_W-1-:4] = 4'($urandom);
      end
      if ($urandom_range(1499) == 0) begin
        word_index[l] = word_index[l] + 1'b1;
      end
      if ($urandom_range(2999) == 0) begin
        bit_offset[l] = OFFSET_W'($urandom);
      end

      lane_word[l] = LANE_WORD_W'({previous_word[l], word} >> bit_offset[l]);
      previous_word[l] = word;
      word_index[l] = word_index[l] + 1'b1;
    end
  endtask

  // Fast-command source: IDLE words with a command now and then
  logic [7:0] fcmd_word = FCMD_IDLE;
  int unsigned fcmd_bit = 0;
  int unsigned reset_commands;
  int unsigned resync_commands;
  int unsigned frame_zero_commands;

  task automatic next_fcmd_bit();
    fcmd = fcmd_word[7-fcmd_bit];
    if (fcmd_bit == 7) begin
      int unsigned pick;
      fcmd_bit = 0;
      pick = $urandom_range(999);
      if (pick < 3) begin
        fcmd_word = FCMD_RESET;
        reset_commands++;
      end else if (pick < 13) begin
        fcmd_word = FCMD_RESYNC;
        resync_commands++;
      end else if (pick < 23) begin
        fcmd_word = FCMD_FRAME_ZERO;
        frame_zero_commands++;
      end else begin
        fcmd_word = FCMD_IDLE;
      end
    end else begin
      fcmd_bit++;
    end
  endtask

  // Events the test must have seen
  int unsigned first_words;
  int unsigned resync_drops;
  int unsigned rephase_drops;
  int unsigned reset_cuts;

  always @(posedge clk) begin
    if (u_check.checking) begin
      first_words += int'(u_check.link_sof);
      resync_drops += int'(u_check.resync && u_check.frames_in_flight);
      rephase_drops += int'(u_check.phase_jump && u_check.previous_run_q && u_check.frames_in_flight);
      reset_cuts += int'(u_check.core_reset && (|u_check.sending_q));
    end
  end

  initial begin
    int unsigned waited;

    // Power-up from a random state, then a reset with a falling edge on both
    // internal resets
    $assertoff(0, u_check);
    lane_word = '0;
    u_check.checking = 1'b0;
    repeat (POWER_UP_CYCLES) @(posedge clk);
    waited = POWER_UP_CYCLES;
    while (!(u_check.u_top.cfg_rst_n && u_check.u_top.core_rst_n)) begin
      if (waited == POWER_UP_LIMIT) $fatal(1, "reset synchronizers still held after power-up");
      @(posedge clk);
      waited++;
    end
    #1 rst_n = 1'b0;
    #1 $asserton(0, u_check);

    first_words = 0;
    resync_drops = 0;
    rephase_drops = 0;
    reset_cuts = 0;
    reset_commands = 0;
    resync_commands = 0;
    frame_zero_commands = 0;
    u_check.checking = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      word_index[l] = PHASE_W'($urandom);
      bit_offset[l] = OFFSET_W'($urandom);
      previous_word[l] = '0;
    end
    lane_word = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      u_check.checking = (cycle >= WARM_UP);
      rst_n = (cycle >= 2) && ($urandom_range(3999) != 0);
      next_lane_words();
      next_fcmd_bit();
    end

    $display(
        "bae_latency_check_tb: %0d cycles, %0d frames sent, %0d RESET, %0d RESYNC, %0d FRAME_ZERO",
        CYCLES, first_words, reset_commands, resync_commands, frame_zero_commands);
    $display("bae_latency_check_tb: frames lost to RESYNC %0d, re-phase %0d, reset %0d",
             resync_drops, rephase_drops, reset_cuts);
    if (first_words < CYCLES / 40 || resync_drops == 0 || rephase_drops == 0 || reset_cuts == 0) begin
      $error("too few frames or losses to exercise the properties");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
