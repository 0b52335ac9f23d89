// Lane stream source and lane reference model for the input capture testbench
package bae_capture_tb_pkg;
  import bae_pkg::*;

  localparam logic [3:0] START = 4'b1010;
  localparam logic [3:0] NEXT = 4'b0101;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned RUN_TO_LOCK = 16;
  localparam bae_sample_t MIMIC_SAMPLE = 12'hA28;

  typedef logic [CHANNELS_PER_LANE-1:0][SAMPLE_W-1:0] lane_samples_t;

  typedef enum int {
    DATA_RANDOM,
    DATA_MIMIC,
    DATA_FULL_SCALE
  } data_mode_e;

  // Seeded xorshift, so a run never depends on the simulator's generator
  int unsigned random_state = 32'h2545_f491;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic int unsigned min_of(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Bit stream of one lane, built a frame at a time
  class lane_source;
    bit stream[$];
    data_mode_e mode;
    int unsigned words_built;
    bit corrupt[int unsigned];
    lane_samples_t sent[$];

    function new();
      mode = DATA_RANDOM;
      words_built = 0;
    endfunction

    // The first frame word sent is word first_word, after delay_bits random bits
    function void restart(data_mode_e data_mode, int unsigned delay_bits, int unsigned first_word);
      stream.delete();
      corrupt.delete();
      sent.delete();
      mode = data_mode;
      words_built = 0;
      for (int unsigned i = 0; i < delay_bits; i++) begin
        stream.push_back(bit'(next_random() & 1));
      end
      build_frame();
      for (int unsigned i = 0; i < first_word * WORD_BITS; i++) begin
        stream.delete(int'(delay_bits));
      end
    endfunction

    function bae_sample_t draw_sample();
      int unsigned kind;
      kind = random_below(4);
      case (mode)
        DATA_MIMIC: return MIMIC_SAMPLE;
        DATA_FULL_SCALE: begin
          case (kind)
            0: return '1;
            1: return bae_sample_t'(32'h0FF + random_below(2));
            2: return bae_sample_t'(random_below(16));
            default: return bae_sample_t'(next_random());
          endcase
        end
        default: return bae_sample_t'(next_random());
      endcase
    endfunction

    function void build_frame();
      lane_samples_t samples;
      for (int c = 0; c < CHANNELS_PER_LANE; c++) samples[c] = draw_sample();
      sent.push_back(samples);

      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        logic [3:0] header;
        logic [WORD_BITS-1:0] word;
        header = (w == 0) ? START : NEXT;
        if (corrupt.exists(words_built)) begin
          logic [3:0] wrong;
          wrong = 4'(next_random());
          if (wrong == header) wrong = ~header;
          header = wrong;
        end
        word = {header, 4'(next_random()), samples[2*w+1], samples[2*w]};
        for (int b = WORD_BITS - 1; b >= 0; b--) stream.push_back(word[b]);
        words_built++;
      end
    endfunction

    function logic [WORD_BITS-1:0] next_raw();
      logic [WORD_BITS-1:0] raw;
      while (stream.size() < WORD_BITS) build_frame();
      for (int b = WORD_BITS - 1; b >= 0; b--) raw[b] = stream.pop_front();
      return raw;
    endfunction

    // Frame words not yet built start at this number
    function int unsigned next_word_number();
      return words_built;
    endfunction

    function void corrupt_word(int unsigned number);
      corrupt[number] = 1'b1;
    endfunction

    function void insert_bit();
      stream.push_front(bit'(next_random() & 1));
    endfunction

    function void drop_bit();
      while (stream.size() < WORD_BITS) build_frame();
      void'(stream.pop_front());
    endfunction
  endclass

  // Reference lane receiver, working on the received bit string
  class lane_model;
    logic [WORD_BITS-1:0] received[$];
    int unsigned offset;
    bit locked;
    int unsigned word;
    bit skip_next;
    logic [3:0] run_headers[$];
    int unsigned bad_in_row;
    bit frame_has_bad;
    bit frame_flags[$];
    logic [WORD_BITS-1:0] aligned;
    logic [WORD_BITS-1:0] aligned_previous;
    bit checkable;
    bit loss;
    string failure;

    function new();
      reset();
    endfunction

    function void reset();
      received.delete();
      offset = 0;
      locked = 0;
      word = 0;
      skip_next = 0;
      run_headers.delete();
      bad_in_row = 0;
      frame_has_bad = 0;
      frame_flags.delete();
      aligned = '0;
      aligned_previous = '0;
      checkable = 0;
      loss = 0;
      failure = "";
    endfunction

    function void accept(logic [WORD_BITS-1:0] raw);
      received.push_back(raw);
    endfunction

    function bit stream_bit(int index);
      if (index < 0) return 1'b0;
      return received[index/WORD_BITS][WORD_BITS-1-(index%WORD_BITS)];
    endfunction

    function void hunt(logic [3:0] header);
      int unsigned run;
      bit acceptable;
      run = run_headers.size();
      acceptable = 0;

      if (header == START) begin
        acceptable = 1;
        for (int unsigned i = 1; i <= min_of(run, 7); i++) begin
          if (run_headers[run-i] == START) acceptable = 0;
        end
      end else if (header == NEXT) begin
        acceptable = 1;
        if (run >= 7) begin
          bit all_next;
          all_next = 1;
          for (int unsigned i = 1; i <= 7; i++) begin
            if (run_headers[run-i] != NEXT) all_next = 0;
          end
          if (all_next) acceptable = 0;
        end
      end

      if (!acceptable) begin
        offset = (offset + 1) % WORD_BITS;
        run_headers.delete();
        skip_next = 1;
        return;
      end

      run_headers.push_back(header);
      if (run_headers.size() == RUN_TO_LOCK) begin
        int last_start;
        last_start = -1;
        foreach (run_headers[i]) if (run_headers[i] == START) last_start = i;
        if (last_start < 0) failure = "locked on a run without a frame start";
        word   = (int'(RUN_TO_LOCK) - last_start) % WORDS_PER_FRAME;
        locked = 1;
        run_headers.delete();
        bad_in_row = 0;
        frame_has_bad = 0;
        frame_flags.delete();
      end
    endfunction

    function void follow(logic [3:0] header);
      bit bad;
      bit lose;
      bad = header != ((word == 0) ? START : NEXT);
      bad_in_row = bad ? bad_in_row + 1 : 0;
      frame_has_bad |= bad;
      lose = bad_in_row >= 4;

      if (word == WORDS_PER_FRAME - 1) begin
        frame_flags.push_back(frame_has_bad);
        frame_has_bad = 0;
        if (frame_flags.size() >= 4) begin
          int n;
          n = frame_flags.size();
          if (frame_flags[n-1] && frame_flags[n-2] && frame_flags[n-3] && frame_flags[n-4]) begin
            lose = 1;
          end
        end
      end

      word = (word + 1) % WORDS_PER_FRAME;
      if (lose) begin
        locked = 0;
        loss   = 1;
        word   = 0;
        run_headers.delete();
      end
    endfunction

    // Moves to the next cycle. The header seen in the cycle that ends is
    // checked, and the new aligned word is cut with the offset of that cycle.
    function void step();
      int unsigned cut_offset;
      int newest;
      int first_bit;
      cut_offset = offset;
      loss = 0;

      if (locked) begin
        follow(aligned[WORD_BITS-1-:4]);
      end else if (skip_next) begin
        skip_next = 0;
      end else if (checkable) begin
        hunt(aligned[WORD_BITS-1-:4]);
      end

      // The input register of the cycle that ends holds the second newest
      // received word. A word with bits from before reset is not checked.
      aligned_previous = aligned;
      newest = int'(received.size()) - 2;
      first_bit = newest * int'(WORD_BITS) - int'(cut_offset);
      for (int i = 0; i < int'(WORD_BITS); i++) begin
        aligned[WORD_BITS-1-i] = (newest < 0) ? 1'b0 : stream_bit(first_bit + i);
      end
      checkable = (newest >= 0) && (first_bit >= 0);
    endfunction
  endclass

endpackage
