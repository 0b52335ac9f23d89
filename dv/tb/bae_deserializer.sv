// Deserializer model for the input lanes
module bae_deserializer
  import bae_pkg::*;
(
    input  logic                              clk_i,
    input  int                                cycle_i,
    output logic [LANES-1:0][LANE_WORD_W-1:0] lane_word_o,
    output logic [LANES-1:0]                  frame_end_o,
    output logic [LANES-1:0][           31:0] frame_index_o
);

  localparam logic [3:0] START_HEADER = 4'b1010;
  localparam logic [3:0] NEXT_HEADER = 4'b0101;
  localparam longint FIRST_WORD_CYCLE = 2;
  localparam longint WORD_BITS = longint'(LANE_WORD_W);
  localparam longint STREAM_WORDS_PER_FRAME = longint'(WORDS_PER_FRAME);
  localparam longint FRAME_STREAM_BITS = STREAM_WORDS_PER_FRAME * WORD_BITS;
  localparam int MAX_DELAY = 95;

  typedef logic [CHANNELS-1:0][SAMPLE_W-1:0] frame_t;

  frame_t frames[$];
  longint delay[LANES] = '{default: 0};
  logic [3:0] reserved[WORDS_PER_FRAME] = '{default: '0};

  // Scenario interface
  function automatic void add_frame(input frame_t frame);
    frames.push_back(frame);
  endfunction

  function automatic void set_delay(input int lane, input int bits);
    if (lane < 0 || lane >= LANES || bits < 0 || bits > MAX_DELAY) begin
      $fatal(1, "deserializer: lane %0d delay %0d out of range", lane, bits);
    end
    delay[lane] = longint'(bits);
  endfunction

  function automatic void set_reserved(input int word, input logic [3:0] value);
    reserved[word] = value;
  endfunction

  function automatic longint floor_div(input longint value, input longint divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  // Word of the aligned stream, zero outside the frame list
  function automatic logic [LANE_WORD_W-1:0] stream_word(input int lane, input longint index);
    int frame;
    int word;

    if (index < 0 || index >= longint'(frames.size()) * STREAM_WORDS_PER_FRAME) return '0;
    frame = int'(index / STREAM_WORDS_PER_FRAME);
    word  = int'(index % STREAM_WORDS_PER_FRAME);
    return {
      (word == 0) ? START_HEADER : NEXT_HEADER,
      reserved[word],
      frames[frame][CHANNELS_PER_LANE*lane+2*word+1],
      frames[frame][CHANNELS_PER_LANE*lane+2*word]
    };
  endfunction

  // Raw word m holds stream bits 32m - d to 32m - d + 31
  function automatic logic [LANE_WORD_W-1:0] raw_word(input int lane, input longint first_bit);
    longint index;
    int shift;
    logic [2*LANE_WORD_W-1:0] pair;

    index = floor_div(first_bit, WORD_BITS);
    shift = int'(first_bit - index * WORD_BITS);
    pair  = {stream_word(lane, index), stream_word(lane, index + 1)};
    return pair[2*LANE_WORD_W-1-shift-:LANE_WORD_W];
  endfunction

  // Drive cycle_i + 1
  always @(posedge clk_i) begin
    longint cycle;
    longint first_bit;
    longint frame;

    cycle = longint'(cycle_i) + 1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_word_o[lane]   <= '0;
      frame_end_o[lane]   <= 1'b0;
      frame_index_o[lane] <= '0;

      if (cycle >= FIRST_WORD_CYCLE) begin
        first_bit = (cycle - FIRST_WORD_CYCLE) * WORD_BITS - delay[lane];
        lane_word_o[lane] <= raw_word(lane, first_bit);

        // Frame end log, also for slots past the last frame
        frame = floor_div(first_bit + WORD_BITS, FRAME_STREAM_BITS) - 1;
        if (frame >= 0 && frame * FRAME_STREAM_BITS + FRAME_STREAM_BITS - 1 >= first_bit) begin
          frame_end_o[lane]   <= 1'b1;
          frame_index_o[lane] <= 32'(frame);
        end
      end
    end
  end

endmodule
