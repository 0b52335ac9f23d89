// Input capture unit testbench
module bae_capture_tb;
  import bae_pkg::*;
  import bae_capture_tb_pkg::*;

  localparam int unsigned LOCK_TIMEOUT = 3000;

  // Cycles with rst_ni high from a random initial state, before the first reset
  localparam int unsigned POWER_UP_CYCLES = 4;
  localparam int unsigned SETTLE_CYCLES = 32;
  localparam int unsigned REPORT_LIMIT = 30;

  // Lanes delayed by 0 to 32 bits end their words in the same raw word or
  // the next one, so they stay within one word of each other
  localparam int unsigned MAX_ALIGNED_DELAY = 32;

  // The first raw word reaches the aligned register two cycles after release
  // and sixteen headers lock the lane, so a lane at offset 0 that starts on
  // word 0 locks 18 cycles after release, and its frame 2 starts then.
  localparam int unsigned CLEAN_LOCK_CYCLE = 18;
  localparam int unsigned CLEAN_FIRST_FRAME = 2;

  // Device under test
  logic                                             clk_i = 1'b0;
  logic                                             rst_ni = 1'b1;
  logic             [   LANES-1:0][LANE_WORD_W-1:0] lane_word;
  bae_config_t                                      config_value;
  bae_seq_t                                         seq_next;
  logic             [   LANES-1:0]                  deskew_driven;
  bae_bank_t        [         1:0]                  bank;
  bae_lane_status_t [   LANES-1:0]                  lane_status;
  bae_act_t         [CHANNELS-1:0]                  operand;
  logic                                             frame_lane_error;
  logic             [   LANES-1:0]                  lane_error;
  logic             [   LANES-1:0]                  lane_loss;
  logic                                             upset;

  bae_input_capture dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_word_i       (lane_word),
      .config_i          (config_value),
      .seq_next_i        (seq_next),
      .deskew_i          (deskew_driven),
      .calib_i           ({bank[1].calib, bank[0].calib}),
      .lane_status_o     (lane_status),
      .operand_o         (operand),
      .frame_lane_error_o(frame_lane_error),
      .lane_error_o      (lane_error),
      .lane_loss_o       (lane_loss),
      .upset_o           (upset)
  );

  always #8 clk_i = ~clk_i;

  // Receiver internals, to check alignment and slips directly
  logic [LANES-1:0][LANE_WORD_W-1:0] peek_aligned;
  logic [LANES-1:0][OFFSET_W-1:0] peek_offset;

  for (genvar l = 0; l < LANES; l++) begin : g_peek
    assign peek_aligned[l] = dut.g_lane[l].u_lane.aligned_o;
    assign peek_offset[l]  = dut.g_lane[l].u_lane.offset_q;
  end

  // Bench state
  lane_source source[LANES];
  lane_model model[LANES];
  int unsigned delay[LANES];
  logic [LANES-1:0] enable;
  int unsigned calib_shift[2][CHANNELS];
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned reset_cycles_left;
  bit reset_hold;
  bit reset_at_edge;
  bit powering_up;
  int unsigned flip_percent;
  bit upset_expected;
  int unsigned flips;
  int unsigned release_cycle;

  // Sequencer model and knobs. The model runs a cycle ahead, because the
  // capture registers its controls from the sequencer's view of the next
  // cycle. phase_now is the phase of the current cycle.
  bit seq_run;
  int unsigned phase;
  int unsigned phase_now;
  int unsigned misses;
  bae_record_t [RECORDS-1:0] records;
  logic [LANES-1:0] deskew_model;
  logic [LANES-1:0] deskew_invert;
  int unsigned off_count[LANES];
  bit marker_previous;
  bit phase_lag;
  bit bank_select;
  int unsigned invalid_percent;
  int unsigned bank_toggle_percent;

  // Capture model
  bit frame_open;
  int unsigned frame_words;
  logic [LANES-1:0] frame_enable;
  bae_record_t frame_record;
  int unsigned frame_start_cycle;
  logic [LANE_WORD_W-1:0] frame_word[WORDS_PER_FRAME][LANES];
  bit frame_locked[WORDS_PER_FRAME][LANES];
  logic [LANES-1:0] expected_error;
  bae_act_t [CHANNELS-1:0] expected_operand;
  bit expected_flag;
  bit window_set;
  logic [LANES-1:0] window_enable;
  int unsigned window_first;
  int unsigned window_last;

  // Values of the previous cycle
  bae_lane_status_t [LANES-1:0] status_previous;
  logic [LANES-1:0] loss_previous;
  logic [LANES-1:0] enable_previous;
  bit previous_valid;
  logic [LANES-1:0][OFFSET_W-1:0] offset_previous;
  int unsigned slip_cycle[LANES];

  // Statistics of the running scenario
  int unsigned valid_frames;
  int unsigned error_events[LANES];
  int unsigned loss_events[LANES];
  int unsigned model_losses[LANES];
  int unsigned first_lock_cycle[LANES];
  int unsigned first_lock_offset[LANES];
  int unsigned ground_index[LANES];
  int unsigned ground_matches;
  int unsigned operand_checks;
  int unsigned saturated;
  int unsigned clean_after;
  int unsigned late_errors;
  int unsigned clean_good;
  bit clean_hand_check;
  bit ground_paused;
  int unsigned hand_checks;

  // Checking
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= REPORT_LIMIT) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic string lane_note(int lane, string what);
    return $sformatf("lane %0d: %s", lane, what);
  endfunction

  function automatic int unsigned true_offset(int unsigned delay_bits);
    return (LANE_WORD_W - delay_bits % LANE_WORD_W) % LANE_WORD_W;
  endfunction

  function automatic bae_act_t calibrate(int unsigned sample, int unsigned shift);
    int unsigned value;
    value = sample / (1 << shift);
    return (value > 255) ? 8'd255 : bae_act_t'(value);
  endfunction

  function automatic logic [3:0] header_of(logic [LANE_WORD_W-1:0] word);
    return word[LANE_WORD_W-1-:4];
  endfunction

  // Sequencer model
  function automatic void sequencer_reset();
    seq_run = 0;
    phase = 0;
    misses = 0;
    records = '0;
    deskew_model = '0;
    marker_previous = 0;
    for (int l = 0; l < LANES; l++) off_count[l] = 0;
  endfunction

  function automatic void sequencer_step();
    bit start_seen;
    bit end_seen;
    bit marker;
    bit set_phase;
    bit rephase;

    // The lane status describes the next cycle. It is checked against the
    // lane model in that cycle.
    start_seen = 0;
    end_seen   = 0;
    for (int l = 0; l < LANES; l++) begin
      if (enable[l] && lane_status[l].locked) begin
        if (lane_status[l].word == 0) start_seen = 1;
        if (lane_status[l].word == PHASE_W'(WORDS_PER_FRAME - 1)) end_seen = 1;
      end
    end
    marker = phase_lag ? marker_previous : (start_seen && !end_seen);
    marker_previous = start_seen && !end_seen;

    phase = (phase + 1) % WORDS_PER_FRAME;
    set_phase = 0;
    rephase = 0;
    if (!seq_run) begin
      if (marker) begin
        seq_run   = 1;
        set_phase = 1;
      end
    end else if (marker) begin
      if (phase == 0) begin
        misses = 0;
      end else begin
        misses++;
        if (misses == 2) begin
          set_phase = 1;
          rephase   = 1;
        end
      end
    end

    if (set_phase) begin
      phase  = 0;
      misses = 0;
      for (int l = 0; l < LANES; l++) begin
        deskew_model[l] = enable[l] && lane_status[l].locked && lane_status[l].word == 1;
        off_count[l] = 0;
      end
    end else if (seq_run && phase == 0) begin
      for (int l = 0; l < LANES; l++) begin
        if (enable[l] && lane_status[l].locked &&
            ((lane_status[l].word == 1 && !deskew_model[l]) ||
             (lane_status[l].word == 0 && deskew_model[l])))
          off_count[l]++;
        else off_count[l] = 0;
        if (off_count[l] == 2) begin
          deskew_model[l] = !deskew_model[l];
          off_count[l] = 0;
        end
      end
    end

    if (phase == 0) begin
      for (int i = RECORDS - 1; i > 0; i--) records[i] = rephase ? '0 : records[i-1];
      if (random_below(100) < bank_toggle_percent) bank_select = !bank_select;
      records[0].valid = seq_run && random_below(100) >= invalid_percent;
      records[0].bank = bank_select;
      records[0].frame_zero = set_phase;
    end
  endfunction

  // Capture model
  function automatic void finish_frame();
    logic [LANES-1:0] good;
    valid_frames++;
    check(frame_words == WORDS_PER_FRAME, "valid frame with missing words");

    for (int l = 0; l < LANES; l++) begin
      lane_samples_t samples;
      good[l] = frame_enable[l];
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        good[l] &= frame_locked[w][l];
        good[l] &= header_of(frame_word[w][l]) == ((w == 0) ? START : NEXT);
      end
      expected_error[l] = frame_enable[l] && !good[l];

      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        for (int k = 0; k < CHANNELS_PER_WORD; k++) begin
          int unsigned channel;
          int unsigned sample;
          channel = l * CHANNELS_PER_LANE + w * CHANNELS_PER_WORD + k;
          sample = int'(frame_word[w][l][k*SAMPLE_W+:SAMPLE_W]);
          samples[w*CHANNELS_PER_WORD+k] = bae_sample_t'(sample);
          expected_operand[channel] = good[l] ?
              calibrate(sample, calib_shift[frame_record.bank][channel]) : '0;
          if (good[l] && expected_operand[channel] == 8'd255) saturated++;
        end
      end

      if (good[l] && frame_start_cycle >= clean_after) clean_good++;

      // A bit slip inside a frame can leave its headers intact and shift its
      // channels, so frames around a slip are compared with the model only
      if (good[l] && !ground_paused) begin
        int found;
        found = -1;
        for (int i = ground_index[l]; i < source[l].sent.size() && found < 0; i++) begin
          if (source[l].sent[i] == samples) found = i;
        end
        check(found >= 0, lane_note(l, "good frame carries samples never sent"));
        if (found >= 0) begin
          ground_index[l] = found + 1;
          ground_matches++;
        end
      end

      if (expected_error[l]) begin
        error_events[l]++;
        if (frame_start_cycle >= clean_after) late_errors++;
      end
    end

    expected_flag = |expected_error;
    window_enable = frame_enable;
    window_set = 1;
    window_first = cycle + 1;
    window_last = cycle + WORDS_PER_FRAME;
  endfunction

  function automatic void capture_reset();
    frame_open = 0;
    frame_words = 0;
    expected_error = '0;
    window_set = 0;
  endfunction

  function automatic void capture_step();
    logic [LANES-1:0][LANE_WORD_W-1:0] deskewed;
    for (int l = 0; l < LANES; l++) begin
      deskewed[l] = (deskew_model[l] ^ deskew_invert[l]) ? model[l].aligned_previous :
          model[l].aligned;
    end

    expected_error = '0;
    if (phase == 0) begin
      if (frame_open && records[1].valid) finish_frame();
      frame_open = 1;
      frame_words = 0;
      frame_enable = enable;
      frame_record = records[0];
      frame_start_cycle = cycle;
    end

    if (frame_open && frame_words < WORDS_PER_FRAME) begin
      for (int l = 0; l < LANES; l++) begin
        frame_word[frame_words][l]   = deskewed[l];
        frame_locked[frame_words][l] = model[l].locked;
      end
      frame_words++;
    end
  endfunction

  // Comparison with the device
  function automatic void compare();
    for (int l = 0; l < LANES; l++) begin
      check(peek_aligned[l] == model[l].aligned, lane_note(l, "aligned word differs"));
      check(int'(peek_offset[l]) == model[l].offset, lane_note(l, "offset differs"));

      if (previous_valid && peek_offset[l] != offset_previous[l]) begin
        check(peek_offset[l] == offset_previous[l] + 1'b1, lane_note(l, "slip not by one"));
        check(cycle - slip_cycle[l] >= 2, lane_note(l, "slip on an unchecked word"));
        slip_cycle[l] = cycle;
      end
    end

    check(lane_error == expected_error, "lane error events differ");
    check(upset == upset_expected,
          upset_expected ? "flipped control copy not flagged" : "upset without injection");

    if (window_set && cycle >= window_first && cycle <= window_last) begin
      operand_checks++;
      check(operand == expected_operand, "operands differ from the reference");
      check(frame_lane_error == expected_flag, "frame lane error flag differs");
    end

    for (int l = 0; l < LANES; l++) begin
      if (window_set && cycle >= window_first && cycle <= window_last && !window_enable[l]) begin
        bae_act_t [CHANNELS_PER_LANE-1:0] channels;
        channels = operand[l*CHANNELS_PER_LANE+:CHANNELS_PER_LANE];
        check(channels == '0, lane_note(l, "disabled but not zeroed"));
      end
    end

    // Frame n of a lane at offset 0 that starts on word 0 has its phase 0 at
    // release + 8n + 2, and its operands nine cycles later.
    if (clean_hand_check && cycle >= release_cycle + 11 && (cycle - release_cycle - 11) % 8 == 0)
    begin
      int unsigned n;
      n = (cycle - release_cycle - 11) / 8;
      if (n >= CLEAN_FIRST_FRAME) begin
        for (int l = 0; l < LANES; l++) begin
          for (int c = 0; c < CHANNELS_PER_LANE; c++) begin
            int unsigned channel;
            bae_act_t expected;
            channel  = l * CHANNELS_PER_LANE + c;
            expected = calibrate(int'(source[l].sent[n][c]), calib_shift[0][channel]);
            check(operand[channel] == expected, lane_note(l, "operand late or wrong"));
          end
        end
        hand_checks++;
      end
    end
  endfunction

  // Every cycle at the falling edge: models first, then the inputs of the
  // cycle, then checks. Scenarios change their knobs after the rising edge.
  always @(negedge clk_i) begin
    if (powering_up) begin
      rst_ni = 1'b1;
      lane_word = $bits(lane_word)'({next_random(), next_random(), next_random()});
      seq_next = $bits(seq_next)'(next_random());
    end else begin
      cycle_step();
    end
  end

  task automatic cycle_step();
    cycle++;

    for (int l = 0; l < LANES; l++) begin
      if (reset_at_edge) model[l].reset();
      else model[l].step();
      if (model[l].loss) model_losses[l]++;
      check(model[l].failure == "", model[l].failure);
    end

    if (previous_valid) begin
      for (int l = 0; l < LANES; l++) begin
        check(status_previous[l].locked == model[l].locked, lane_note(l, "lock status differs"));
        if (model[l].locked) begin
          check(int'(status_previous[l].word) == model[l].word, lane_note(l, "word index differs"));
        end
        check(loss_previous[l] == (model[l].loss && enable_previous[l]), lane_note(
              l, "loss event differs"));
        if (loss_previous[l]) loss_events[l]++;
      end
    end

    for (int l = 0; l < LANES; l++) begin
      if (model[l].locked && first_lock_cycle[l] == 0) begin
        first_lock_cycle[l]  = cycle;
        first_lock_offset[l] = model[l].offset;
      end
    end

    // The sequencer model holds the view of this cycle here
    if (reset_at_edge) begin
      sequencer_reset();
      capture_reset();
    end else begin
      capture_step();
    end
    phase_now = phase;
    deskew_driven = deskew_model ^ deskew_invert;

    // Inputs of this cycle, and the view of the next one
    reset_hold = reset_cycles_left > 0;
    if (reset_hold) reset_cycles_left--;
    rst_ni = !reset_hold;
    for (int l = 0; l < LANES; l++) begin
      if (reset_hold) begin
        lane_word[l] = LANE_WORD_W'(next_random());
      end else begin
        lane_word[l] = source[l].next_raw();
        model[l].accept(lane_word[l]);
      end
    end
    config_value.lane_enable = enable;
    sequencer_step();
    seq_next.run = seq_run;
    seq_next.phase = PHASE_W'(phase);
    seq_next.records = records;

    upset_expected = 0;
    if (!reset_hold && random_below(100) < flip_percent) flip_control();

    #1;
    if (!reset_hold) compare();

    previous_valid  = !reset_hold;
    status_previous = lane_status;
    loss_previous   = lane_loss;
    enable_previous = enable;
    offset_previous = peek_offset;
    reset_at_edge   = reset_hold;
  endtask

  // One flipped copy of a triplicated group. A stage control group reloads
  // at the next edge, and a group clocked on change opens the gate of the
  // flipped copy, so either way the flip is outvoted for one cycle and
  // flagged in that cycle.
  `define BAE_FLIP(group, copy, position) \
    case (copy) \
      0: dut.group.g_copy[0].u_copy.q_q[(position) % $bits(dut.group.q_o)] ^= 1'b1; \
      1: dut.group.g_copy[1].u_copy.q_q[(position) % $bits(dut.group.q_o)] ^= 1'b1; \
      default: dut.group.g_copy[2].u_copy.q_q[(position) % $bits(dut.group.q_o)] ^= 1'b1; \
    endcase

  function automatic void flip_control();
    int unsigned group;
    int unsigned copy;
    int unsigned position;
    copy = random_below(3);
    position = random_below(32);
    group = random_below(4);
    case (group)
      0: `BAE_FLIP(u_word_stage, copy, position)
      1: `BAE_FLIP(u_lane_check, copy, position)
      2: `BAE_FLIP(g_lane[0].u_lane.u_lock, copy, position)
      default: `BAE_FLIP(g_lane[0].u_lane.u_word, copy, position)
    endcase
    upset_expected = 1;
    flips++;
  endfunction

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  // Scenario control
  function automatic void randomize_banks();
    for (int b = 0; b < 2; b++) begin
      bank[b].conv = '0;
      for (int latent = 0; latent < LATENTS; latent++) bank[b].dense[latent] = '0;
      for (int c = 0; c < CHANNELS; c++) begin
        calib_shift[b][c] = random_below(8);
        bank[b].calib[c]  = bae_calib_t'(calib_shift[b][c]);
      end
      bank[b].conv_shift  = bae_shift_t'(next_random());
      bank[b].dense_shift = bae_shift_t'(next_random());
    end
  endfunction

  function automatic void clear_statistics();
    valid_frames = 0;
    ground_matches = 0;
    operand_checks = 0;
    saturated = 0;
    late_errors = 0;
    clean_good = 0;
    hand_checks = 0;
    clean_after = 32'hFFFF_FFFF;
    for (int l = 0; l < LANES; l++) begin
      error_events[l] = 0;
      loss_events[l] = 0;
      model_losses[l] = 0;
      first_lock_cycle[l] = 0;
      first_lock_offset[l] = 0;
      ground_index[l] = 0;
      slip_cycle[l] = 0;
    end
  endfunction

  task automatic begin_scenario(string name, data_mode_e mode, bit random_start);
    int unsigned first_word;
    $display("scenario: %s", name);
    randomize_banks();
    enable = '1;
    deskew_invert = '0;
    phase_lag = 0;
    invalid_percent = 0;
    bank_toggle_percent = 50;
    clean_hand_check = 0;
    ground_paused = 0;
    flip_percent = 0;
    reset_cycles_left = 3;
    do run(1); while (reset_cycles_left != 0);
    clear_statistics();
    first_word = random_start ? random_below(WORDS_PER_FRAME) : 0;
    for (int l = 0; l < LANES; l++) source[l].restart(mode, delay[l], first_word);
    release_cycle = cycle + 1;
  endtask

  // Stops after the last cycle of a frame slot, so the next knob change
  // takes effect at phase 0
  task automatic run_to_frame_end();
    do run(1); while (phase_now != WORDS_PER_FRAME - 1);
  endtask

  task automatic wait_locked();
    int unsigned waited;
    bit all_locked;
    waited = 0;
    do begin
      run(1);
      waited++;
      all_locked = 1;
      for (int l = 0; l < LANES; l++) if (enable[l] && !model[l].locked) all_locked = 0;
    end while (!all_locked && waited < LOCK_TIMEOUT);
    check(all_locked, "lanes did not lock");
  endtask

  task automatic settle();
    wait_locked();
    run(SETTLE_CYCLES);
    clean_after = cycle;
    late_errors = 0;
    clean_good = 0;
    ground_paused = 0;
  endtask

  function automatic void expect_clean(int unsigned frames);
    check(late_errors == 0, "lane errors after settling");
    check(clean_good >= frames * $countones(enable), "too few good frames after settling");
    check(ground_matches > 0, "no frame compared with the sent data");
  endfunction

  function automatic void expect_lock_offsets();
    for (int l = 0; l < LANES; l++) begin
      check(first_lock_offset[l] == true_offset(delay[l]), lane_note(l, "false offset"));
    end
  endfunction

  function automatic int unsigned total_losses();
    int unsigned total;
    total = 0;
    for (int l = 0; l < LANES; l++) total += loss_events[l];
    return total;
  endfunction

  // First word number of a frame that has not been built yet
  function automatic int unsigned next_frame_word(int l);
    return (source[l].next_word_number() / WORDS_PER_FRAME + 1) * WORDS_PER_FRAME;
  endfunction

  // Scenarios
  task automatic scenario_clean_lock();
    for (int l = 0; l < LANES; l++) delay[l] = 0;
    begin_scenario("offset 0, lock time and latency", DATA_RANDOM, 0);
    bank_toggle_percent = 0;
    bank_select = 0;
    clean_hand_check = 1;
    run(240);

    for (int l = 0; l < LANES; l++) begin
      check(first_lock_cycle[l] == release_cycle + CLEAN_LOCK_CYCLE, lane_note(l, "lock time"));
      check(error_events[l] == 0, lane_note(l, "lane errors on a clean start"));
    end
    check(hand_checks >= 25, "too few latency checks");
    clean_hand_check = 0;
  endtask

  task automatic scenario_offsets();
    int unsigned offsets_delay[3] = '{0, 31, 1};
    for (int r = 0; r < 3; r++) begin
      for (int l = 0; l < LANES; l++) delay[l] = offsets_delay[(l+r)%3];
      begin_scenario($sformatf("offsets 0, 1 and 31, rotation %0d", r), DATA_RANDOM, 1);
      settle();
      run(160);
      expect_lock_offsets();
      expect_clean(15);
      check(total_losses() == 0, "loss on clean data");
    end
  endtask

  task automatic scenario_skew();
    // Lane 1 a word behind the others, across a raw-word boundary
    int unsigned skew_delay[3] = '{5, 37, 2};
    for (int l = 0; l < LANES; l++) delay[l] = skew_delay[l%3];
    begin_scenario("lanes a word apart", DATA_RANDOM, 1);
    settle();
    run(160);
    expect_lock_offsets();
    expect_clean(15);

    // Wrong deskew on lane 0 spoils its frames only
    clear_statistics();
    clean_after = 0;
    run_to_frame_end();
    deskew_invert[0] = 1'b1;
    run(5 * WORDS_PER_FRAME);
    deskew_invert = '0;
    run(3 * WORDS_PER_FRAME);
    check(error_events[0] == 5, "wrong deskew went unnoticed");
    for (int l = 1; l < LANES; l++) check(error_events[l] == 0, "wrong deskew hit another lane");

    // Phase 0 a cycle after every lane's word 0, so every lane needs deskew 1
    for (int l = 0; l < LANES; l++) delay[l] = 1 + 15 * (l % 3);
    begin_scenario("every lane deskewed", DATA_RANDOM, 1);
    phase_lag = 1;
    settle();
    run(160);
    check(deskew_driven == '1, "lanes not deskewed");
    expect_clean(15);
  endtask

  task automatic scenario_false_lock();
    int unsigned mimic_delay[3] = '{8, 20, 13};
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) delay[l] = mimic_delay[(l+r)%3];
      begin_scenario($sformatf("channels imitate headers, rotation %0d", r), DATA_MIMIC, 1);
      settle();
      run(160);
      expect_lock_offsets();
      expect_clean(15);
      check(total_losses() == 0, "loss on steady data");
    end
  endtask

  task automatic scenario_loss();
    int unsigned word;
    int unsigned errors_before;
    int unsigned offset_before;
    for (int l = 0; l < LANES; l++) delay[l] = random_below(MAX_ALIGNED_DELAY + 1);
    begin_scenario("loss of lock and relock", DATA_RANDOM, 1);
    settle();
    offset_before = model[0].offset;

    // Three bad headers in a row, across a frame boundary
    word = next_frame_word(0) + 6;
    for (int i = 0; i < 3; i++) source[0].corrupt_word(word + i);
    errors_before = error_events[0];
    run(64);
    check(loss_events[0] == 0, "three bad headers lost lock");
    check(error_events[0] - errors_before == 2, "three bad headers over two frames");

    // Four bad headers in a row
    word = next_frame_word(0) + 3;
    for (int i = 0; i < 4; i++) source[0].corrupt_word(word + i);
    run(64);
    check(loss_events[0] == 1, "four bad headers kept lock");
    settle();
    check(model[0].offset == offset_before, "relocked at another offset");

    // One bad header in each of three frames
    word = next_frame_word(0);
    for (int i = 0; i < 3; i++) source[0].corrupt_word(word + WORDS_PER_FRAME * i + 2 + i);
    errors_before = error_events[0];
    run(64);
    check(loss_events[0] == 1, "three bad frames lost lock");
    check(error_events[0] - errors_before == 3, "three bad frames not flagged");

    // One bad header in each of four frames
    word = next_frame_word(0);
    for (int i = 0; i < 4; i++) source[0].corrupt_word(word + WORDS_PER_FRAME * i + 7);
    run(64);
    check(loss_events[0] == 2, "four bad frames kept lock");
    settle();
    for (int l = 1; l < LANES; l++) check(loss_events[l] == 0, "loss on an untouched lane");

    // A bit gained and a bit lost on the line
    offset_before = model[0].offset;
    source[0].insert_bit();
    ground_paused = 1;
    run(16);
    check(loss_events[0] == 3, "inserted bit kept lock");
    settle();
    check(model[0].offset == (offset_before + LANE_WORD_W - 1) % LANE_WORD_W,
          "wrong offset after an inserted bit");
    source[0].drop_bit();
    ground_paused = 1;
    run(16);
    check(loss_events[0] == 4, "dropped bit kept lock");
    settle();
    check(model[0].offset == offset_before, "wrong offset after a dropped bit");
    run(80);
    expect_clean(8);
  endtask

  task automatic scenario_disabled_lane();
    int unsigned word;
    int unsigned lane;
    lane = LANES - 1;
    for (int l = 0; l < LANES; l++) delay[l] = random_below(MAX_ALIGNED_DELAY + 1);
    begin_scenario("disabled lane", DATA_RANDOM, 1);
    settle();

    // Disabled lanes are zeroed silently, even when they lose lock
    run(random_below(WORDS_PER_FRAME));
    enable[lane] = 1'b0;
    run(2 * WORDS_PER_FRAME);
    clear_statistics();
    run(24);
    word = next_frame_word(lane);
    for (int i = 0; i < 5; i++) source[lane].corrupt_word(word + i);
    run(80);
    check(model_losses[lane] > 0, "disabled lane never lost lock");
    check(error_events[lane] == 0, "disabled lane raised a lane error");
    check(loss_events[lane] == 0, "disabled lane raised a loss");
    check(valid_frames > 10, "too few frames with a disabled lane");

    enable[lane] = 1'b1;
    settle();
    run(120);
    expect_clean(10);
  endtask

  task automatic scenario_traffic();
    for (int l = 0; l < LANES; l++) delay[l] = random_below(96);
    begin_scenario("errors, invalid frames and a reset in traffic", DATA_RANDOM, 1);
    invalid_percent = 30;
    for (int step = 0; step < 400; step++) begin
      int l;
      l = int'(random_below(LANES));
      if (random_below(100) < 20)
        source[l].corrupt_word(source[l].next_word_number() + random_below(8));
      if (random_below(1000) < 15) enable[l] = 1'b0;
      else if (random_below(100) < 10) enable[l] = 1'b1;
      if (step == 250) reset_cycles_left = 2 + random_below(3);
      run(8);
    end
    check(valid_frames > 100, "too few valid frames");
    check(operand_checks > 800, "too few operand checks");
  endtask

  task automatic scenario_full_scale();
    for (int l = 0; l < LANES; l++) delay[l] = random_below(MAX_ALIGNED_DELAY + 1);
    begin_scenario("full scale calibration", DATA_FULL_SCALE, 1);
    settle();
    run(400);
    expect_clean(40);
    check(saturated > 0, "no saturated activation");
  endtask

  task automatic scenario_control_upsets();
    for (int l = 0; l < LANES; l++) delay[l] = random_below(MAX_ALIGNED_DELAY + 1);
    begin_scenario("flipped copies of the stage controls", DATA_RANDOM, 1);
    settle();
    flips = 0;
    flip_percent = 30;
    run(800);
    flip_percent = 0;
    run(2 * WORDS_PER_FRAME);
    expect_clean(80);
    check(flips > 150, "too few control flips");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) random_state = seed * 32'h9E37_79B9 + 1;
    config_value = '0;
    seq_next = '0;
    deskew_driven = '0;
    lane_word = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    reset_cycles_left = 0;
    reset_at_edge = 1;
    previous_valid = 0;
    bank_select = 0;
    enable = '1;
    deskew_invert = '0;
    for (int l = 0; l < LANES; l++) begin
      source[l] = new();
      model[l]  = new();
      delay[l]  = 0;
    end
    sequencer_reset();
    capture_reset();
    clear_statistics();

    // rst_ni starts high and falls only after a few cycles, so that every
    // flop, gated ones included, sees a falling reset edge
    $assertoff(0, dut);
    powering_up = 1;
    run(POWER_UP_CYCLES);
    reset_cycles_left = 1;
    powering_up = 0;
    @(negedge clk_i);
    #2 $asserton(0, dut);

    scenario_clean_lock();
    scenario_offsets();
    scenario_skew();
    scenario_false_lock();
    scenario_loss();
    scenario_disabled_lane();
    scenario_traffic();
    scenario_full_scale();
    scenario_control_upsets();

    $display("capture unit test, %0d lanes: %0d checks, %0d errors", LANES, checks, errors);
    if (errors != 0) $fatal(1, "capture unit test failed");
    $finish;
  end

endmodule
