// Link receiver and decision sequencer unit testbench with a frame-level reference model
module bae_classifier_control_tb;
  import bae_classifier_pkg::*;

  localparam int unsigned SEED = 32'h3c1a_55e7;
  localparam int unsigned TRAFFIC_CYCLES = 30000;
  localparam int unsigned UPSET_CYCLES = 8000;
  localparam int unsigned UPSET_SPACING = 23;
  localparam int unsigned RECOVERIES = 200;
  localparam int unsigned RECOVERY_CYCLES = 40;
  localparam int unsigned RESETS = 40;
  localparam int unsigned LINK_W = bae_pkg::LINK_W;
  localparam int unsigned FRAME_BITS = bae_pkg::FRAME_BITS;
  localparam int unsigned WORDS = bae_pkg::WORDS_PER_FRAME;
  localparam int unsigned UNKNOWN_CYCLES = START_TO_DECISION;

  // Copies of a TMR register, written and flipped by the testbench
  `define BAE_TB_SET3(instance, value) \
    instance.g_copy[0].u_copy.q_q = value; \
    instance.g_copy[1].u_copy.q_q = value; \
    instance.g_copy[2].u_copy.q_q = value;

  `define BAE_TB_FLIP(instance, copy, position) \
    case (copy) \
      0: instance.g_copy[0].u_copy.q_q[(position) % $bits(instance.q_o)] ^= 1'b1; \
      1: instance.g_copy[1].u_copy.q_q[(position) % $bits(instance.q_o)] ^= 1'b1; \
      default: instance.g_copy[2].u_copy.q_q[(position) % $bits(instance.q_o)] ^= 1'b1; \
    endcase

  // Clock and units, wired as in the top
  logic                         clk;
  logic                         rst_n;
  logic            [LINK_W-1:0] link_word;
  logic                         link_sof;
  logic                         link_valid;
  bae_frame_end_t               frame_end;
  bae_frame_data_t              frame_data;
  bae_receiving_t               receiving;
  logic                         stray;
  logic                         receiver_upset;
  bae_stage_t                   stage;
  bae_token_t                   token;
  logic                         latest_bank;
  logic            [ BANKS-1:0] bank_in_use;
  logic                         sequencer_upset;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bae_link_receiver u_receiver (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_word_i (link_word),
      .link_sof_i  (link_sof),
      .link_valid_i(link_valid),
      .frame_end_o (frame_end),
      .frame_data_o(frame_data),
      .receiving_o (receiving),
      .stray_o     (stray),
      .upset_o     (receiver_upset)
  );

  bae_decision_sequencer u_sequencer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .frame_end_i  (frame_end),
      .crc_ok_i     (frame_data.crc_ok),
      .receiving_i  (receiving),
      .stage_o      (stage),
      .token_o      (token),
      .latest_bank_o(latest_bank),
      .bank_in_use_o(bank_in_use),
      .upset_o      (sequencer_upset)
  );

  // The datapath units, for their assertions on the strobes, also after a
  // scrambled state. Their outputs are judged by the classifier cases.
  bae_tree_bank_t [BANKS-1:0] bank;
  bae_leaf_t      [TREES-1:0] leaf;
  bae_decision_t              decision;

  always_comb begin
    for (int b = 0; b < BANKS; b++) bank[b] = '0;
  end

  bae_tree_evaluator u_evaluator (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .stage_i  (stage),
      .feature_i(frame_data.feature),
      .bank_i   (bank),
      .leaf_o   (leaf)
  );

  bae_score_unit u_score_unit (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_i         (stage),
      .leaf_i          (leaf),
      .counter_i       (frame_data.counter),
      .lane_error_i    (frame_data.lane_error),
      .bank_i          (bank),
      .trigger_enable_i(1'b1),
      .token_i         (token),
      .decision_o      (decision)
  );

  // One frame as sent and as the model judges it
  typedef struct {
    int              start;
    int              sent_words;
    int              words;
    bit              ended;
    bit              cut;
    bit              bank;
    bit              sync_error;
    bit              crc_error;
    bit              lane_error;
    bit [15:0]       counter;
    bit [7:0]        feature[FEATURES];
    bit [LINK_W-1:0] word[WORDS];
  } frame_t;

  // One cycle at the port
  typedef struct {
    bit              sof;
    bit              valid;
    bit [LINK_W-1:0] word;
  } port_t;

  int            cycle = 0;
  int            errors = 0;
  int            checks = 0;
  bit     [31:0] random_state = SEED;
  port_t         pending              [$];
  frame_t        frames               [$];
  int            current = -1;
  int            stray_cycles         [$];
  int            unknown_until = 0;
  bit            latest_known = 1'b1;
  bit            model_latest = 1'b0;
  int            decided = 0;
  int            cut_count = 0;
  int            crc_count = 0;
  int            sync_count = 0;
  int            stray_count = 0;
  int            flips = 0;
  int            recoveries = 0;
  bit            upsets_on = 1'b0;
  bit            previous_bank = 1'b0;
  bit            release_next = 1'b0;

  function automatic bit [31:0] draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int below(int limit);
    return int'(draw() % limit);
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  `define BAE_TB_EXPECT(actual, expected, what) \
    begin \
      checks++; \
      if ((actual) != (expected)) begin \
        fail($sformatf("%s: got %0h, expected %0h", what, actual, expected)); \
      end \
    end

  // CRC-8, polynomial 0x07, initial value 0, bit by bit over the string
  function automatic bit [7:0] crc8(bit string_bits[FRAME_BITS], int count);
    bit [7:0] crc = '0;
    for (int i = 0; i < count; i++) begin
      bit feedback = crc[7] ^ string_bits[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // Frames: 0 good, 1 bad sync, 2 bad CRC; the sender may cut any of them
  function automatic frame_t make_frame(int fault);
    frame_t frame;
    bit string_bits[FRAME_BITS];
    bit [7:0] crc;

    if (below(5) == 0) previous_bank = !previous_bank;
    frame.bank = previous_bank;
    frame.lane_error = below(4) == 0;
    frame.counter = 16'(draw());
    for (int f = 0; f < FEATURES; f++) frame.feature[f] = 8'(draw());

    string_bits = '{default: 0};
    for (int i = 0; i < 4; i++) string_bits[i] = bae_pkg::FRAME_SYNC[3-i];
    if (fault == 1) begin
      int bad = 1 + below(15);
      for (int i = 0; i < 4; i++) string_bits[i] ^= bad[3-i];
    end
    string_bits[4] = frame.bank;
    string_bits[5] = frame.lane_error;
    string_bits[6] = draw() % 2 == 1;
    string_bits[7] = draw() % 2 == 1;
    for (int i = 0; i < 16; i++) string_bits[8+i] = frame.counter[15-i];
    for (int f = 0; f < FEATURES; f++) begin
      for (int i = 0; i < 8; i++) string_bits[24+8*f+i] = frame.feature[f][7-i];
    end
    crc = crc8(string_bits, FRAME_BITS - 8);
    if (fault == 2) crc ^= 8'(1 + below(255));
    for (int i = 0; i < 8; i++) string_bits[FRAME_BITS-8+i] = crc[7-i];

    for (int k = 0; k < WORDS; k++) begin
      for (int j = 0; j < LINK_W; j++) frame.word[k][LINK_W-1-j] = string_bits[k*LINK_W+j];
    end
    return frame;
  endfunction

  task automatic push_frame(frame_t frame, int words);
    for (int k = 0; k < words; k++) begin
      pending.push_back('{sof: k == 0, valid: 1'b1, word: frame.word[k]});
    end
  endtask

  // Stimulus: a queue of port cycles, refilled with frames, cuts, gaps and strays
  task automatic plan_traffic();
    int     choice = below(100);
    frame_t frame;
    int     words = WORDS;
    bit     cut_by_start = 1'b0;

    if (choice < 12) begin
      for (int i = below(4); i >= 0; i--) pending.push_back('{sof: 1'b0, valid: 1'b0, word: '0});
      return;
    end
    if (choice < 17) begin
      for (int i = below(3); i >= 0; i--) begin
        pending.push_back('{sof: 1'b0, valid: 1'b1, word: LINK_W'(draw())});
      end
      return;
    end
    if (choice < 20) begin
      pending.push_back('{sof: 1'b1, valid: 1'b0, word: LINK_W'(draw())});
      return;
    end

    frame = make_frame(choice < 26 ? 1 : (choice < 32 ? 2 : 0));
    if (choice >= 32 && choice < 40) words = 1 + below(WORDS - 1);
    if (choice >= 40 && choice < 48) begin
      words = 1 + below(WORDS - 1);
      cut_by_start = 1'b1;
    end

    push_frame(frame, words);
    if (words < WORDS && !cut_by_start) begin
      pending.push_back('{sof: below(4) == 0, valid: 1'b0, word: LINK_W'(draw())});
    end
    if (cut_by_start) push_frame(make_frame(0), WORDS);
  endtask

  // Model: the decisions, stage strobes and bank use that the port history implies
  task automatic model_port(port_t port);
    bit start = port.sof && port.valid;
    bit taken = current >= 0 && port.valid && !port.sof;

    if (current >= 0 && !taken) begin
      frames[current].ended = 1'b1;
      frames[current].cut = 1'b1;
      current = -1;
    end else if (taken) begin
      int k = frames[current].words;
      for (int j = 0; j < LINK_W; j++) frames[current].word[k][j] = port.word[j];
      frames[current].words++;
      if (frames[current].words == WORDS) begin
        bit string_bits[FRAME_BITS];
        for (int w = 0; w < WORDS; w++) begin
          for (int j = 0; j < LINK_W; j++)
          string_bits[w*LINK_W+j] = frames[current].word[w][LINK_W-1-j];
        end
        frames[current].crc_error = crc8(string_bits, FRAME_BITS) != 8'h00;
        for (int i = 0; i < 16; i++) frames[current].counter[15-i] = string_bits[8+i];
        for (int f = 0; f < FEATURES; f++) begin
          for (int i = 0; i < 8; i++) frames[current].feature[f][7-i] = string_bits[24+8*f+i];
        end
        frames[current].lane_error = string_bits[5];
        frames[current].ended = 1'b1;
        current = -1;
      end
    end else if (port.valid && !port.sof) begin
      stray_cycles.push_back(cycle + 1);
    end

    if (start) begin
      frame_t frame;
      frame.start = cycle;
      frame.words = 1;
      frame.word[0] = port.word;
      frame.bank = port.word[LINK_W-1-FRAME_BANK_BIT];
      frame.sync_error = port.word[LINK_W-1-:4] != bae_pkg::FRAME_SYNC;
      frames.push_back(frame);
      current = frames.size() - 1;
    end
  endtask

  function automatic bit complete(frame_t frame);
    return frame.ended && !frame.cut;
  endfunction

  function automatic bit good(frame_t frame);
    return complete(frame) && !frame.sync_error && !frame.crc_error;
  endfunction

  // A stage bank is compared only with its load strobe
  function automatic bae_stage_t stage_mask(bae_stage_t stage);
    bae_stage_t mask = '1;
    mask.level_bank = stage.level_load;
    mask.score_bank = stage.score_load;
    return mask;
  endfunction

  // Checks of the outputs in the current cycle
  task automatic check_outputs();
    bae_token_t expected_token = '0;
    bae_stage_t expected_stage = '0;
    bit [BANKS-1:0] expected_in_use = '0;
    bit data_due = 1'b0;
    frame_t data_frame;
    bit expected_stray = 1'b0;

    for (int n = 0; n < frames.size(); n++) begin
      frame_t frame = frames[n];
      int age = cycle - frame.start;
      if (age == START_TO_DECISION) begin
        expected_token.valid = 1'b1;
        expected_token.bank = frame.bank;
        expected_token.sync_error = frame.sync_error;
        expected_token.crc_error = complete(frame) && frame.crc_error;
        expected_token.cut = frame.cut;
      end
      if (complete(frame)) begin
        for (int level = 0; level < DEPTH; level++) begin
          if (age == LAST_WORD + ROOT_STAGE + level) begin
            expected_stage.level_load[level] = 1'b1;
            expected_stage.level_bank[level] = frame.bank;
          end
        end
        if (age == LAST_WORD + ROOT_STAGE) begin
          data_due   = 1'b1;
          data_frame = frame;
        end
        if (age == LAST_WORD + SCORE_STAGE) begin
          expected_stage.score_load = 1'b1;
          expected_stage.score_bank = frame.bank;
        end
        if (good(frame) && age == LAST_WORD + 2) begin
          latest_known = 1'b1;
          model_latest = frame.bank;
        end
      end
      if (age >= 1 && age <= START_TO_DECISION - 1) expected_in_use[frame.bank] = 1'b1;
    end
    if (latest_known) expected_in_use[model_latest] = 1'b1;
    while (stray_cycles.size() > 0 && stray_cycles[0] < cycle) void'(stray_cycles.pop_front());
    if (stray_cycles.size() > 0 && stray_cycles[0] == cycle) expected_stray = 1'b1;

    if (cycle < unknown_until) return;

    `BAE_TB_EXPECT(token.valid ? token : '0, expected_token, "decision token")
    `BAE_TB_EXPECT(stage & stage_mask(stage), expected_stage, "stage strobes")
    `BAE_TB_EXPECT(stray, expected_stray, "stray word")
    if (latest_known) begin
      `BAE_TB_EXPECT(latest_bank, model_latest, "latest bank")
      `BAE_TB_EXPECT(bank_in_use, expected_in_use, "banks in use")
    end
    if (data_due) begin
      `BAE_TB_EXPECT(frame_data.crc_ok, !data_frame.crc_error, "CRC result")
      `BAE_TB_EXPECT(frame_data.counter, data_frame.counter, "frame counter")
      `BAE_TB_EXPECT(frame_data.lane_error, data_frame.lane_error, "lane-error flag")
      for (int f = 0; f < FEATURES; f++) begin
        `BAE_TB_EXPECT(frame_data.feature[f], data_frame.feature[f], $sformatf("feature %0d", f))
      end
    end

    if (expected_token.valid) begin
      decided++;
      cut_count += int'(expected_token.cut);
      crc_count += int'(expected_token.crc_error);
      sync_count += int'(expected_token.sync_error);
    end
    stray_count += int'(expected_stray);
  endtask

  // Frames decided long ago leave the model
  task automatic prune();
    while (frames.size() > 0 && cycle - frames[0].start > START_TO_DECISION && frames[0].ended) begin
      void'(frames.pop_front());
      if (current >= 0) current--;
    end
  endtask

  // One cycle: check the outputs, then drive and model the port for the next edge
  task automatic step(bit scramble_now = 1'b0);
    port_t port;

    @(negedge clk);
    check_outputs();
    if (release_next) begin
      rst_n = 1'b1;
      release_next = 1'b0;
    end
    if (scramble_now) scramble();

    if (pending.size() == 0) plan_traffic();
    port = pending.pop_front();
    link_sof = port.sof;
    link_valid = port.valid;
    link_word = port.word;
    model_port(port);
    prune();

    if (upsets_on && cycle % UPSET_SPACING == 0) begin
      int copy = below(3);
      int position = below(1 << 16);
      case (below(
          5
      ))
        0: begin
          `BAE_TB_FLIP(u_receiver.u_control, copy, position)
        end
        1: begin
          `BAE_TB_FLIP(u_receiver.u_frame, copy, position)
        end
        2: begin
          `BAE_TB_FLIP(u_sequencer.u_state, copy, position)
        end
        3: begin
          `BAE_TB_FLIP(u_sequencer.u_fields, copy, position)
        end
        default: begin
          `BAE_TB_FLIP(u_sequencer.u_far, copy, position)
        end
      endcase
      flips++;
      #1;
      checks++;
      if (!(receiver_upset || sequencer_upset)) fail("flip not flagged");
    end

    cycle++;
  endtask

  // Reset from the current cycle; the model forgets every frame, and the
  // first cycle out of reset takes the port
  task automatic reset_for(int cycles);
    @(negedge clk);
    check_outputs();
    rst_n = 1'b0;
    link_sof = 1'b0;
    link_valid = 1'b0;
    frames.delete();
    stray_cycles.delete();
    pending.delete();
    current = -1;
    latest_known = 1'b1;
    model_latest = 1'b0;
    cycle++;
    repeat (cycles) begin
      @(negedge clk);
      `BAE_TB_EXPECT(token, bae_token_t'(0), "token in reset")
      `BAE_TB_EXPECT(stage, bae_stage_t'(0), "stage strobes in reset")
      `BAE_TB_EXPECT(stray, 1'b0, "stray in reset")
      cycle++;
    end
    release_next = 1'b1;
  endtask

  // Arbitrary voted state in both units; frames started before it are not judged
  task automatic scramble();
    logic [$bits(u_receiver.u_control.q_o)-1:0] receiver_count;
    logic [  $bits(u_receiver.u_frame.q_o)-1:0] receiver_frame;
    logic [ $bits(u_sequencer.u_state.q_o)-1:0] sequencer_valid;
    logic [$bits(u_sequencer.u_fields.q_o)-1:0] sequencer_fields;
    logic [   $bits(u_sequencer.u_far.q_o)-1:0] sequencer_far;

    for (int i = 0; i < $bits(receiver_count); i++) receiver_count[i] = draw() % 2 == 1;
    for (int i = 0; i < $bits(receiver_frame); i++) receiver_frame[i] = draw() % 2 == 1;
    for (int i = 0; i < $bits(sequencer_valid); i++) sequencer_valid[i] = draw() % 2 == 1;
    for (int i = 0; i < $bits(sequencer_fields); i++) sequencer_fields[i] = draw() % 2 == 1;
    for (int i = 0; i < $bits(sequencer_far); i++) sequencer_far[i] = draw() % 2 == 1;
    `BAE_TB_SET3(u_receiver.u_control, receiver_count)
    `BAE_TB_SET3(u_receiver.u_frame, receiver_frame)
    `BAE_TB_SET3(u_sequencer.u_state, sequencer_valid)
    `BAE_TB_SET3(u_sequencer.u_fields, sequencer_fields)
    `BAE_TB_SET3(u_sequencer.u_far, sequencer_far)
    unknown_until = cycle + UNKNOWN_CYCLES;
    latest_known  = 1'b0;
    for (int n = 0; n < frames.size(); n++) frames[n].start = -1000;
    recoveries++;
  endtask

  initial begin
    rst_n = 1'b0;
    link_sof = 1'b0;
    link_valid = 1'b0;
    link_word = '0;
    repeat (3) @(negedge clk);

    // A start of frame in the first cycle out of reset
    release_next = 1'b1;
    push_frame(make_frame(0), WORDS);
    repeat (TRAFFIC_CYCLES) step();

    upsets_on = 1'b1;
    repeat (UPSET_CYCLES) step();
    upsets_on = 1'b0;

    for (int r = 0; r < RESETS; r++) begin
      repeat (below(40)) step();
      reset_for(1 + below(3));
      if (below(2) == 0) push_frame(make_frame(below(3)), WORDS);
      repeat (30) step();
    end

    // Invariants from reset do not hold in an arbitrary state, so the units'
    // assertions are off until it has passed
    for (int r = 0; r < RECOVERIES; r++) begin
      $assertoff(0, u_receiver);
      $assertoff(0, u_sequencer);
      step(1'b1);
      repeat (UNKNOWN_CYCLES + 1) step();
      $asserton(0, u_receiver);
      $asserton(0, u_sequencer);
      repeat (RECOVERY_CYCLES - UNKNOWN_CYCLES - 2) step();
    end

    $display("cycles %0d, checks %0d, decisions %0d (cut %0d, CRC %0d, sync %0d), stray %0d",
             cycle, checks, decided, cut_count, crc_count, sync_count, stray_count);
    $display("flips %0d, recoveries %0d", flips, recoveries);
    if (cut_count == 0 || crc_count == 0 || sync_count == 0 || stray_count == 0 || flips == 0) begin
      fail("a fault kind was never exercised");
    end
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
