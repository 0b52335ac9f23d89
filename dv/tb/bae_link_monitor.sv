// Output link monitor with frame checks and latency measurement
module bae_link_monitor
  import bae_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input int                      cycle_i,
    input logic [LINK_W-1:0]       link_word_i,
    input logic                    link_sof_i,
    input logic                    link_valid_i,
    input logic                    sda_oe_i,
    input logic [ LANES-1:0]       frame_end_i,
    input logic [ LANES-1:0][31:0] frame_index_i,
    input logic [ LANES-1:0]       lane_enable_i,
    input logic                    lanes_changing_i,
    input logic                    cut_allowed_i
);

  localparam int LATENCY_CYCLES = 40;
  localparam int STRING_BITS = WORDS_PER_FRAME * LINK_W;
  localparam int COUNTER_BITS = 16;
  localparam logic [3:0] FRAME_SYNC_BITS = 4'b1010;
  localparam logic [LINK_W-1:0] IDLE_LINK_WORD = {4'b0101, {(LINK_W - 4) {1'b0}}};
  localparam logic [7:0] POLYNOMIAL = 8'h07;

  // A lane change may leave frames off schedule until the re-phase that
  // follows two markers later has reached the output, plus a frame each side
  localparam int CHANGE_SETTLE_CYCLES = LATENCY_CYCLES + 4 * WORDS_PER_FRAME;

  localparam int HISTORY = 64;
  localparam int WINDOW = 4;
  localparam int NO_CYCLE = 32'h8000_0000;

  // Frame end log from the deserializer
  int history_frame[HISTORY];
  int history_cycle[HISTORY][LANES];
  logic [LANES-1:0] history_enable[HISTORY];

  initial begin
    foreach (history_frame[slot]) history_frame[slot] = -1;
  end

  // Frame being received
  logic in_frame = 1'b0;
  int word_count = 0;
  int sof_cycle = 0;
  logic [STRING_BITS-1:0] frame_bits = '0;

  // Counter sequence
  logic counter_known = 1'b0;
  logic [COUNTER_BITS-1:0] last_counter = '0;

  int settle_until = NO_CYCLE;
  logic started = 1'b0;

  // Results
  int failures = 0;
  int frames_seen = 0;
  int frames_measured = 0;
  int frames_off_schedule = 0;
  int frames_cut = 0;
  int counter_restarts = 0;
  int latency_min = 0;
  int latency_max = 0;

  function automatic void fail(input string message);
    failures++;
    $display("%%Error: link monitor, cycle %0d: %s", cycle_i, message);
  endfunction

  function automatic logic [7:0] crc8(input logic [STRING_BITS-1:0] bits);
    logic [7:0] crc = 8'h00;
    for (int position = STRING_BITS - 1; position >= 8; position--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ bits[position]) ? POLYNOMIAL : 8'h00);
    end
    return crc;
  endfunction

  // Last raw word of the latest lane, among enabled lanes at most one word
  // apart, for the frame slot that ends nearest to one latency before sof
  function automatic int reference_cycle(input int sof);
    int best = NO_CYCLE;
    int best_distance = WINDOW + 1;
    int target = sof - LATENCY_CYCLES;

    foreach (history_frame[slot]) begin
      if (history_frame[slot] < 0) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        int own;
        int latest;
        int distance;

        if (!history_enable[slot][lane] || history_cycle[slot][lane] == NO_CYCLE) continue;
        own = history_cycle[slot][lane];
        latest = own;
        for (int other = 0; other < LANES; other++) begin
          if (history_enable[slot][other] && history_cycle[slot][other] == own + 1) begin
            latest = history_cycle[slot][other];
          end
        end

        distance = (latest > target) ? latest - target : target - latest;
        if (distance < best_distance) begin
          best = latest;
          best_distance = distance;
        end
      end
    end
    return best;
  endfunction

  function automatic void check_frame();
    logic [3:0] sync;
    logic lane_error;
    logic [1:0] reserved;
    logic [COUNTER_BITS-1:0] counter;
    logic [7:0] crc;
    int reference;
    int latency;
    logic exempt;

    sync = frame_bits[STRING_BITS-1-:4];
    lane_error = frame_bits[STRING_BITS-6];
    reserved = frame_bits[STRING_BITS-7-:2];
    counter = frame_bits[STRING_BITS-9-:COUNTER_BITS];
    crc = frame_bits[7:0];
    frames_seen++;

    // Fields
    if (sync != FRAME_SYNC_BITS) fail($sformatf("frame at %0d has sync %b", sof_cycle, sync));
    if (reserved != 2'b00)
      fail($sformatf("frame at %0d has reserved bits %b", sof_cycle, reserved));
    if (crc != crc8(frame_bits)) begin
      fail($sformatf("frame at %0d has CRC %02h, expected %02h", sof_cycle, crc, crc8(frame_bits)));
    end

    // Counter sequence
    if (counter == '0) begin
      if (counter_known) counter_restarts++;
    end else if (!counter_known) begin
      fail($sformatf("first frame after reset at %0d carries counter %0d", sof_cycle, counter));
    end else if (counter != last_counter + 1'b1) begin
      fail($sformatf("counter %0d after %0d in frame at %0d", counter, last_counter, sof_cycle));
    end
    counter_known = 1'b1;
    last_counter = counter;

    // Latency
    exempt = lane_error || lane_enable_i == '0 || sof_cycle <= settle_until;
    reference = reference_cycle(sof_cycle);
    latency = sof_cycle - reference;
    if (reference == NO_CYCLE) begin
      if (exempt) frames_off_schedule++;
      else fail($sformatf("frame at %0d matches no input frame", sof_cycle));
    end else begin
      if (frames_measured == 0 || latency < latency_min) latency_min = latency;
      if (frames_measured == 0 || latency > latency_max) latency_max = latency;
      frames_measured++;
      if (latency != LATENCY_CYCLES) begin
        if (exempt) frames_off_schedule++;
        else fail($sformatf("frame at %0d has latency %0d", sof_cycle, latency));
      end
    end
  endfunction

  // Nothing is checked before rst_ni has been asserted once, because the
  // block's state is undefined until then
  always @(posedge clk_i) begin
    if (!rst_ni) started = 1'b1;
    if (started) observe();
  end

  function automatic void observe();
    int slot;

    // Deserializer log
    for (int lane = 0; lane < LANES; lane++) begin
      if (frame_end_i[lane]) begin
        slot = int'(frame_index_i[lane] % HISTORY);
        if (history_frame[slot] != int'(frame_index_i[lane])) begin
          history_frame[slot]  = int'(frame_index_i[lane]);
          history_enable[slot] = '0;
          for (int other = 0; other < LANES; other++) history_cycle[slot][other] = NO_CYCLE;
        end
        history_cycle[slot][lane]  = cycle_i;
        history_enable[slot][lane] = lane_enable_i[lane];
      end
    end

    if (lanes_changing_i) settle_until = cycle_i + CHANGE_SETTLE_CYCLES;

    if (!rst_ni) check_reset_outputs();
    else if ($isunknown({link_word_i, link_sof_i, link_valid_i, sda_oe_i})) fail("unknown output");
    else if (!link_valid_i) check_idle_word();
    else take_frame_word();
  endfunction

  function automatic void check_reset_outputs();
    if (link_word_i !== IDLE_LINK_WORD || link_sof_i !== 1'b0 || link_valid_i !== 1'b0) begin
      fail($sformatf(
           "link output %h, sof %b, valid %b in reset", link_word_i, link_sof_i, link_valid_i));
    end
    if (sda_oe_i !== 1'b0) fail("sda_oe_o asserted in reset");

    if (in_frame) frames_cut++;
    in_frame = 1'b0;
    counter_known = 1'b0;
  endfunction

  function automatic void check_idle_word();
    if (link_sof_i) fail("link_sof_o without link_valid_o");
    if (link_word_i != IDLE_LINK_WORD) fail($sformatf("idle word %h", link_word_i));

    // Only a fast RESET may cut a frame short
    if (in_frame) begin
      if (cut_allowed_i) frames_cut++;
      else fail($sformatf("frame at %0d stops after %0d words", sof_cycle, word_count));
      in_frame = 1'b0;
    end
  endfunction

  function automatic void take_frame_word();
    if (link_sof_i) begin
      if (in_frame) fail($sformatf("frame at %0d stops after %0d words", sof_cycle, word_count));
      in_frame   = 1'b1;
      word_count = 0;
      sof_cycle  = cycle_i;
    end else if (!in_frame) begin
      fail($sformatf("valid word %h outside a frame", link_word_i));
      return;
    end

    frame_bits = {frame_bits[STRING_BITS-LINK_W-1:0], link_word_i};
    word_count++;
    if (word_count == WORDS_PER_FRAME) begin
      check_frame();
      in_frame = 1'b0;
    end
  endfunction

  // Summary for the end of the run
  function automatic int report();
    $display("link monitor: %0d frames, latency %0d to %0d on %0d of them", frames_seen,
             latency_min, latency_max, frames_measured);
    $display("link monitor: %0d off schedule, %0d cut, %0d counter restarts, %0d failures",
             frames_off_schedule, frames_cut, counter_restarts, failures);
    return failures;
  endfunction

endmodule
