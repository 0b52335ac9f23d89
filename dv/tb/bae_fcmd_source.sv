// Fast-command source model
module bae_fcmd_source
  import bae_pkg::*;
#(
    parameter int unsigned WORD_PHASE = 0
) (
    input  logic clk_i,
    output logic fcmd_o
);

  localparam int unsigned WORD_BITS = 8;

  // Rising edges since time 0, so the bit driven after edge n is at the
  // port in cycle n
  int unsigned cycle = 0;

  // Line state
  logic [WORD_BITS-1:0] chunk;
  int unsigned chunk_bits;
  int unsigned position;
  logic [WORD_BITS-1:0] last_word;
  event bit_sent;

  // Requests from the tasks
  logic [WORD_BITS-1:0] request_word;
  bit request = 1'b0;
  int unsigned request_last;
  int unsigned slip_bits = 0;

  // The line carries IDLE from time 0, already in its word phase
  initial begin
    chunk = FCMD_IDLE;
    chunk_bits = WORD_BITS;
    last_word = FCMD_IDLE;
    position = (WORD_BITS - WORD_PHASE % WORD_BITS) % WORD_BITS;
    fcmd_o = chunk[WORD_BITS-1-position];
    position++;
  end

  always @(posedge clk_i) begin
    cycle++;

    // Next chunk at a word boundary
    if (position == chunk_bits) begin
      position   = 0;
      chunk_bits = WORD_BITS;
      if (slip_bits != 0) begin
        chunk = last_word << (WORD_BITS - slip_bits);
        chunk_bits = slip_bits;
        slip_bits = 0;
      end else if (request) begin
        chunk = request_word;
        request_last = cycle + WORD_BITS - 1;
        request = 1'b0;
      end else begin
        chunk = FCMD_IDLE;
      end
      if (chunk_bits == WORD_BITS) begin
        last_word = chunk;
      end
    end

    fcmd_o <= chunk[WORD_BITS-1-position];
    position++;
    ->bit_sent;
  end

  // Sends one word at the next word boundary and returns once its last bit
  // is on the line, with the cycle of that bit
  task automatic send_word(input logic [WORD_BITS-1:0] word, output int unsigned last_cycle);
    request_word = word;
    request = 1'b1;
    do @(bit_sent); while (request);
    last_cycle = request_last;
    while (cycle < last_cycle) @(bit_sent);
  endtask

  // Delays the line by some bits at the next word boundary. The gap repeats
  // the tail of the last word, as a receiver that slipped would see it.
  task automatic slip(input int unsigned bits);
    slip_bits = bits % WORD_BITS;
    while (slip_bits != 0) @(bit_sent);
  endtask

endmodule
