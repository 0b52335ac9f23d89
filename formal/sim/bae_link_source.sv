// Random link traffic for the classifier testbenches: frames with good or bad
// sync and CRC, back to back or with gaps, cut by valid or by an early start,
// stray words and starts without valid
module bae_link_source
  import bae_pkg::*;
(
    input  logic           clk_i,
    output bae_link_word_t link_word_o,
    output logic           link_sof_o,
    output logic           link_valid_o
);

  typedef logic [FRAME_BITS-1:0] frame_t;

  frame_t      frame;
  int unsigned next_word;
  int unsigned frames;
  int unsigned cuts;

  // Frame string bit i goes first, so it sits at the top of the vector
  function automatic frame_t random_frame();
    frame_t      bits;
    logic  [7:0] crc;
    for (int i = 0; i < FRAME_BITS; i += 32) begin
      bits[FRAME_BITS-1-i-:32] = $urandom;
    end
    if ($urandom_range(7) != 0) begin
      bits[FRAME_BITS-1-:4] = FRAME_SYNC;
    end
    crc = '0;
    for (int i = 0; i < FRAME_BITS - 8; i++) begin
      crc = crc8_update(crc, bits[FRAME_BITS-1-i]);
    end
    bits[7:0] = ($urandom_range(7) != 0) ? crc : crc ^ 8'($urandom_range(255, 1));
    return bits;
  endfunction

  function automatic bae_link_word_t frame_word(input frame_t bits, input int unsigned word);
    return bits[FRAME_BITS-1-word*LINK_W-:LINK_W];
  endfunction

  task automatic start_frame();
    frame = random_frame();
    link_word_o = frame_word(frame, 0);
    link_sof_o = 1'b1;
    link_valid_o = 1'b1;
    next_word = 1;
    frames++;
  endtask

  initial begin
    next_word = 0;
    frames = 0;
    cuts = 0;
    link_word_o = '0;
    link_sof_o = 1'b0;
    link_valid_o = 1'b0;
  end

  always @(negedge clk_i) begin
    link_word_o = LINK_W'($urandom);
    link_sof_o = 1'b0;
    link_valid_o = 1'b0;
    if (next_word != 0) begin
      case ($urandom_range(39))
        0: begin
          next_word = 0;
          cuts++;
        end
        1: begin
          start_frame();
          cuts++;
        end
        default: begin
          link_word_o = frame_word(frame, next_word);
          link_valid_o = 1'b1;
          next_word = (next_word == WORDS_PER_FRAME - 1) ? 0 : next_word + 1;
        end
      endcase
    end else begin
      case ($urandom_range(15))
        0, 1: link_valid_o = 1'b1;
        2: link_sof_o = 1'b1;
        3, 4, 5: ;
        default: start_frame();
      endcase
    end
  end

endmodule
