// Sequencer unit testbench with a cycle reference model
module bae_sequencer_tb;
  import bae_pkg::*;

  localparam int unsigned SEED = 32'h5e9_1e4c;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned RECOVERY_BOUND = 16;
  localparam int unsigned POWER_UP_CYCLES = 4;

  // Lanes for the three-lane cases, folded onto lane 0 in the small build
  localparam int unsigned MIDDLE_LANE = 1 % LANES;
  localparam int unsigned LAST_LANE = LANES - 1;

  // Copies of a TMR register, written and flipped by the testbench
  `define BAE_TB_SET3(instance, value) \
    dut.instance.g_copy[0].u_copy.q_q = value; \
    dut.instance.g_copy[1].u_copy.q_q = value; \
    dut.instance.g_copy[2].u_copy.q_q = value;

  `define BAE_TB_FLIP(instance, copy, position) \
    case (copy) \
      0: dut.instance.g_copy[0].u_copy.q_q[(position) % $bits(dut.instance.q_o)] ^= 1'b1; \
      1: dut.instance.g_copy[1].u_copy.q_q[(position) % $bits(dut.instance.q_o)] ^= 1'b1; \
      default: dut.instance.g_copy[2].u_copy.q_q[(position) % $bits(dut.instance.q_o)] ^= 1'b1; \
    endcase

  // Clock and DUT
  logic clk;
  logic rst_n;
  logic rst_cfg_n;
  bae_lane_status_t [LANES-1:0] lane_status;
  bae_config_t config_q;
  bae_fcmd_t fcmd;
  bae_fcmd_t fcmd_next;
  logic swap_request;
  bae_seq_t seq;
  bae_seq_t seq_next;
  logic [LANES-1:0] deskew;
  logic active_bank;
  logic swap_pending;
  logic [1:0] bank_in_use;
  logic rephase;
  logic upset;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bae_sequencer dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rst_cfg_ni    (rst_cfg_n),
      .lane_status_i (lane_status),
      .config_i      (config_q),
      .fcmd_i        (fcmd),
      .fcmd_next_i   (fcmd_next),
      .swap_request_i(swap_request),
      .seq_o         (seq),
      .seq_next_o    (seq_next),
      .deskew_o      (deskew),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending),
      .bank_in_use_o (bank_in_use),
      .rephase_o     (rephase),
      .upset_o       (upset)
  );

  // The next view as it was clocked, for the cycle that it describes
  bae_seq_t seq_next_clocked;

  always @(posedge clk) seq_next_clocked <= seq_next;

  // Stimulus for the coming cycle
  bit powering_up = 1'b1;
  int cycle = 0;
  int lane_start[LANES];
  bit lane_present[LANES];
  bit [LANES-1:0] enable_next = '1;
  bit core_reset_next = 1'b1;
  bit cfg_reset_next = 1'b1;
  bit resync_next;
  bit zero_next;
  bit swap_next;
  int errors = 0;
  int checks = 0;
  int rephase_count = 0;
  int acquire_count = 0;
  int swap_count = 0;
  bit [31:0] random_state = SEED;

  // Lane state of the current cycle, as the model sees it
  bit now_locked[LANES];
  int now_word[LANES];
  bit seen_locked[LANES];
  int seen_word[LANES];
  bit [LANES-1:0] enable_previous = '1;
  bit swap_previous;
  bit core_reset_previous = 1'b1;
  bit cfg_reset_previous = 1'b1;
  bit previous_run;
  bit previous_bank;

  // Reference model, registered part
  bit [1:0] model_state;
  int model_phase;
  bit model_miss;
  bit model_valid[RECORDS];
  bit model_bank[RECORDS];
  bit model_zero[RECORDS];
  bit model_deskew[LANES];
  int model_drift_count[LANES];
  bit model_zero_wait;
  bit model_rephase;
  bit model_started;
  bit model_active_bank;
  bit model_swap_pending;

  // Reference model, values seen in the cycle
  bit model_run;
  bit model_rephase_event;
  bit [1:0] model_bank_in_use;

  // Injection for the coming cycle
  bit inject_next;
  bit [1:0] inject_state;
  int inject_phase;
  bit inject_miss;
  bit [RECORDS-1:0] inject_valid;
  bit [RECORDS-1:0] inject_bank;
  bit [RECORDS-1:0] inject_zero;
  bit [LANES-1:0] inject_deskew;
  bit [LANES-1:0] inject_deskew_previous;
  bit [LANES-1:0] inject_seen;
  int inject_phase_counted;
  bit inject_zero_pending;
  bit inject_rephase;
  bit flip_next;
  bit expect_upset;

  function automatic bit [31:0] draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int below(int limit);
    return int'(draw() % limit);
  endfunction

  function automatic int word_at(int l, int n);
    return ((n - lane_start[l]) % 8 + 8) % 8;
  endfunction

  function automatic int phase_at(int start, int n);
    return ((n - start) % 8 + 8) % 8;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // Model reset values
  task automatic model_core_reset();
    model_state = SEQ_ACQUIRE;
    model_phase = 0;
    model_miss  = 0;
    for (int n = 0; n < RECORDS; n++) begin
      model_valid[n] = 0;
      model_bank[n]  = 0;
      model_zero[n]  = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      model_deskew[l] = 0;
      model_drift_count[l] = 0;
    end
    model_zero_wait = 0;
    model_rephase   = 0;
    model_started   = 1;
  endtask

  // Model: the state registered at the start of the cycle, from the previous
  // cycle and the lane state of this cycle
  task automatic model_advance();
    bit start_seen = 0;
    bit end_seen = 0;
    bit marker;
    bit live[LANES];
    int count;
    bit acquire;
    bit miss;
    bit rephase_now;
    bit load;
    bit off;

    for (int l = 0; l < LANES; l++) begin
      live[l] = enable_previous[l] && now_locked[l];
      if (live[l] && now_word[l] == 0) start_seen = 1;
      if (live[l] && now_word[l] == 7) end_seen = 1;
    end
    // A marker in the cycle of a RESYNC pulse is ignored
    marker = start_seen && !end_seen && !fcmd.resync;

    count = (model_phase + 1) % 8;
    acquire = !model_run && marker;
    miss = model_run && marker && count != 0;
    rephase_now = miss && model_miss;
    load = acquire || rephase_now;

    if (model_run && marker) model_miss = miss && !rephase_now;
    else if (!model_run) model_miss = 0;
    model_state   = (model_run || acquire) ? SEQ_RUN : SEQ_ACQUIRE;
    model_phase   = load ? 0 : count;
    model_rephase = rephase_now;

    if (model_phase == 0) begin
      for (int n = RECORDS - 1; n > 0; n--) begin
        model_valid[n] = load ? 0 : model_valid[n-1];
        model_bank[n]  = model_bank[n-1];
        model_zero[n]  = model_zero[n-1];
      end
      model_valid[0]  = (model_state == SEQ_RUN);
      model_zero[0]   = load || model_zero_wait;
      model_zero_wait = 0;
    end
    model_started = (model_phase == 0);

    for (int l = 0; l < LANES; l++) begin
      if (load) begin
        model_deskew[l] = live[l] && now_word[l] == 1;
        model_drift_count[l] = 0;
      end else if (!model_run || fcmd.resync) begin
        model_drift_count[l] = 0;
      end else if (model_phase == 0) begin
        off = now_locked[l] && now_word[l] == (model_deskew[l] ? 0 : 1);
        if (!off) begin
          model_drift_count[l] = 0;
        end else if (model_drift_count[l] == 1) begin
          model_drift_count[l] = 0;
          model_deskew[l] = !model_deskew[l];
        end else begin
          model_drift_count[l] = 1;
        end
      end
    end
  endtask

  task automatic model_inject();
    model_state = inject_state;
    model_phase = inject_phase;
    model_miss  = inject_miss;
    for (int n = 0; n < RECORDS; n++) begin
      model_valid[n] = inject_valid[n];
      model_bank[n]  = inject_bank[n];
      model_zero[n]  = inject_zero[n];
    end
    for (int l = 0; l < LANES; l++) begin
      model_deskew[l] = inject_deskew[l];
      model_drift_count[l] = int'(inject_seen[l]);
    end
    model_zero_wait = inject_zero_pending;
    model_rephase   = inject_rephase;
    model_started   = 0;
  endtask

  // Model: commands, swap and frame zero within the cycle
  task automatic model_settle();
    bit forced;
    bit swap;

    forced = fcmd.resync || !(model_state inside {SEQ_ACQUIRE, SEQ_RUN});
    model_run = !forced && model_state == SEQ_RUN && !core_reset_next;
    model_rephase_event = model_rephase && !forced;
    if (!model_run) begin
      for (int n = 0; n < RECORDS; n++) model_valid[n] = 0;
    end

    swap = model_swap_pending && model_phase == 0 && !core_reset_next;
    if (swap) begin
      model_active_bank  = !model_active_bank;
      model_swap_pending = 0;
    end

    if (model_started) model_bank[0] = model_active_bank;
    if (fcmd.frame_zero && model_phase == 0) model_zero[0] = 1;
    else if (fcmd.frame_zero) model_zero_wait = 1;

    model_bank_in_use = '0;
    model_bank_in_use[model_active_bank] = 1;
    for (int n = 0; n < 3; n++) begin
      if (model_valid[n]) model_bank_in_use[model_bank[n]] = 1;
    end
  endtask

  task automatic compare();
    expect_true(seq.run == model_run, $sformatf("run %0b, model %0b", seq.run, model_run));
    expect_true(seq.phase == PHASE_W'(model_phase), $sformatf(
                "phase %0d, model %0d", seq.phase, model_phase));
    for (int n = 0; n < RECORDS; n++) begin
      expect_true(seq.records[n].valid == model_valid[n], $sformatf(
                  "record %0d valid %0b, model %0b", n, seq.records[n].valid, model_valid[n]));
      if (model_valid[n]) begin
        expect_true(seq.records[n].bank == model_bank[n], $sformatf(
                    "record %0d bank %0b, model %0b", n, seq.records[n].bank, model_bank[n]));
        expect_true(
            seq.records[n].frame_zero == model_zero[n], $sformatf(
            "record %0d frame_zero %0b, model %0b", n, seq.records[n].frame_zero, model_zero[n]));
      end
    end
    for (int l = 0; l < LANES; l++) begin
      expect_true(deskew[l] == model_deskew[l], $sformatf(
                  "lane %0d deskew %0b, model %0b", l, deskew[l], model_deskew[l]));
    end
    expect_true(rephase == model_rephase_event, $sformatf(
                "rephase %0b, model %0b", rephase, model_rephase_event));
    expect_true(active_bank == model_active_bank, $sformatf(
                "active bank %0b, model %0b", active_bank, model_active_bank));
    expect_true(swap_pending == model_swap_pending, $sformatf(
                "swap pending %0b, model %0b", swap_pending, model_swap_pending));
    expect_true(bank_in_use == model_bank_in_use, $sformatf(
                "bank in use %b, model %b", bank_in_use, model_bank_in_use));
    expect_true(upset == expect_upset, $sformatf("upset %0b, expected %0b", upset, expect_upset));

    // A deposit, a reset or an illegal state breaks the chain of views
    if (!(core_reset_next || core_reset_previous || inject_next || dut.illegal_state)) begin
      expect_true(seq == seq_next_clocked, "view differs from the next view of the cycle before");
    end
  endtask

  // Deposit the injected state into every copy
  task automatic dut_inject();
    bae_record_t [RECORDS-1:0] records;
    for (int n = 0; n < RECORDS; n++) begin
      records[n] = '{valid: inject_valid[n], bank: inject_bank[n], frame_zero: inject_zero[n]};
    end
    `BAE_TB_SET3(u_state, inject_state)
    `BAE_TB_SET3(u_phase, PHASE_W'(inject_phase))
    `BAE_TB_SET3(u_phase_counted, PHASE_W'(inject_phase_counted))
    `BAE_TB_SET3(u_miss, inject_miss)
    `BAE_TB_SET3(u_records, records)
    `BAE_TB_SET3(u_deskew, inject_deskew)
    `BAE_TB_SET3(u_deskew_previous, inject_deskew_previous)
    `BAE_TB_SET3(u_drift_seen, inject_seen)
    `BAE_TB_SET3(u_zero_pending, inject_zero_pending)
    `BAE_TB_SET3(u_rephase, inject_rephase)
  endtask

  // One flipped copy in a random register
  task automatic dut_flip();
    int copy = below(3);
    int position = below(32);
    int target = below(12);
    case (target)
      0: `BAE_TB_FLIP(u_state, copy, position)
      1: `BAE_TB_FLIP(u_phase, copy, position)
      2: `BAE_TB_FLIP(u_phase_counted, copy, position)
      3: `BAE_TB_FLIP(u_miss, copy, position)
      4: `BAE_TB_FLIP(u_records, copy, position)
      5: `BAE_TB_FLIP(u_deskew, copy, position)
      6: `BAE_TB_FLIP(u_deskew_previous, copy, position)
      7: `BAE_TB_FLIP(u_drift_seen, copy, position)
      8: `BAE_TB_FLIP(u_zero_pending, copy, position)
      9: `BAE_TB_FLIP(u_rephase, copy, position)
      10: `BAE_TB_FLIP(u_active_bank, copy, position)
      default: `BAE_TB_FLIP(u_swap_pending, copy, position)
    endcase
  endtask

  // Inputs of the cycle
  task automatic drive();
    cycle++;

    // The configuration reset comes from rst_ni, which resets the core too
    core_reset_next = core_reset_next || cfg_reset_next;

    rst_n = !core_reset_next;
    rst_cfg_n = !cfg_reset_next;
    fcmd = '{reset: 1'b0, resync: resync_next, frame_zero: zero_next};
    swap_request = swap_next;
    config_q.lane_enable = enable_next;
    for (int l = 0; l < LANES; l++) begin
      lane_status[l].locked = lane_present[l];
      lane_status[l].word   = PHASE_W'(word_at(l, cycle + 1));
    end
    if (inject_next) dut_inject();
    expect_upset = flip_next;
    if (flip_next) dut_flip();
  endtask

  // Model and checks of the cycle, then the stimulus is consumed
  task automatic check();
    if (cfg_reset_next || cfg_reset_previous) begin
      model_active_bank  = 0;
      model_swap_pending = 0;
    end else begin
      model_swap_pending = model_swap_pending || swap_previous;
    end
    if (core_reset_next || core_reset_previous) begin
      model_core_reset();
    end else if (inject_next) begin
      model_inject();
    end else begin
      model_advance();
    end
    model_settle();
    compare();
    rephase_count += int'(rephase);
    acquire_count += int'(seq.run && !previous_run);
    swap_count += int'(active_bank != previous_bank && !cfg_reset_next);
    previous_run  = seq.run;
    previous_bank = active_bank;

    for (int l = 0; l < LANES; l++) begin
      seen_locked[l] = now_locked[l];
      seen_word[l] = now_word[l];
      now_locked[l] = lane_present[l];
      now_word[l] = word_at(l, cycle + 1);
    end
    enable_previous = enable_next;
    swap_previous = swap_next && !cfg_reset_next;
    core_reset_previous = core_reset_next;
    cfg_reset_previous = cfg_reset_next;
    resync_next = 0;
    zero_next = 0;
    swap_next = 0;
    inject_next = 0;
    flip_next = 0;
  endtask

  // Inputs after the falling edge, checks before the rising one. Scenarios
  // wait on cycle_done, so the cycle code exists once in the simulation.
  event cycle_done;

  always begin
    @(negedge clk);
    if (!powering_up) begin
      drive();
      #1;
      check();
      ->cycle_done;
    end
  end

  // The commands of the coming cycle are known here, so the decoder's view of
  // the next cycle is given now, for the rest of this cycle.
  task automatic step();
    fcmd_next = '{reset: 1'b0, resync: resync_next, frame_zero: zero_next};
    @(cycle_done);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic reset_both();
    core_reset_next = 1;
    cfg_reset_next  = 1;
    for (int l = 0; l < LANES; l++) lane_present[l] = 0;
    enable_next = '1;
    steps(3);
    core_reset_next = 0;
    cfg_reset_next  = 0;
    step();
  endtask

  // Lanes locked with word 0 at cycles start + 8k, from the cycle after next
  task automatic lanes_aligned(int start);
    for (int l = 0; l < LANES; l++) begin
      lane_start[l]   = start;
      lane_present[l] = 1;
    end
  endtask

  // Step to the next cycle in which lane l is locked at word 0
  task automatic to_lane_start(int l);
    do step(); while (!(seen_locked[l] && seen_word[l] == 0));
  endtask

  function automatic int valid_records();
    int count = 0;
    for (int n = 0; n < RECORDS; n++) count += int'(seq.records[n].valid);
    return count;
  endfunction

  // Acquire and steady RUN
  task automatic test_acquire();
    int start;
    $display("test: acquire");
    reset_both();
    steps(10);
    expect_true(!seq.run, "no marker, still in ACQUIRE");
    start = cycle + 3;
    lanes_aligned(start);
    while (cycle < start - 1) step();
    expect_true(!seq.run, "ACQUIRE before the first marker");
    step();
    expect_true(seq.run && seq.phase == 0, "first marker starts RUN at phase 0");
    expect_true(seq.records[0].valid && seq.records[0].frame_zero,
                "acquiring frame valid with frame_zero");
    expect_true(!seq.records[1].valid, "no older frame after acquire");
    steps(8);
    expect_true(seq.phase == 0 && seq.records[0].valid && !seq.records[0].frame_zero,
                "second frame");
    expect_true(seq.records[1].valid && seq.records[1].frame_zero, "first frame moved to record 1");
    repeat (40) begin
      step();
      expect_true(seq.run && seq.phase == PHASE_W'(phase_at(start, cycle)) && !rephase,
                  "steady RUN follows the marker");
    end
  endtask

  // Deskew choice at the acquiring marker
  task automatic test_acquire_deskew();
    int start;
    $display("test: deskew choice at acquire");
    reset_both();
    steps(5);
    start = cycle + 6;
    lanes_aligned(start);
    if (LANES >= 3) begin
      lane_start[MIDDLE_LANE] = start - 1;
      lane_start[LAST_LANE]   = start - 2;
    end
    while (cycle < start) step();
    expect_true(seq.run && seq.phase == 0, "RUN at the latest lane's start");
    if (LANES >= 3) begin
      expect_true(deskew == LANES'(3'b010), "one-word-early lane gets deskew 1, two words early 0");
      repeat (48) begin
        step();
        expect_true(!rephase && seq.phase == PHASE_W'(phase_at(start, cycle)),
                    "a lane two words off never moves the phase");
      end
    end else begin
      expect_true(deskew == '0, "single lane has deskew 0");
    end
  endtask

  // Misses: a single wrong marker is forgiven, the second in a row re-phases
  task automatic test_miss_and_rephase();
    int start;
    $display("test: miss and re-phase");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(30);

    // wrong for one marker, then back on time
    repeat (3) begin
      to_lane_start(0);
      steps(2);
      for (int l = 0; l < LANES; l++) lane_start[l] = start + 3;
      to_lane_start(0);
      expect_true(seq.run && seq.phase == PHASE_W'(phase_at(start, cycle)) && !rephase,
                  "first miss keeps the phase");
      steps(2);
      for (int l = 0; l < LANES; l++) lane_start[l] = start;
      to_lane_start(0);
      expect_true(seq.phase == 0 && !rephase, "on-time marker clears the miss");
    end

    // wrong twice
    for (int l = 0; l < LANES; l++) lane_start[l] = start + 3;
    to_lane_start(0);
    expect_true(seq.phase == PHASE_W'(3) && !rephase, "first miss");
    steps(8);
    expect_true(rephase && seq.run && seq.phase == 0, "second consecutive miss re-phases");
    for (int n = 0; n < RECORDS; n++) begin
      expect_true(seq.records[n].valid == (n == 0), "re-phase keeps only the new frame");
    end
    expect_true(seq.records[0].frame_zero, "re-phase frame carries frame_zero");
    step();
    expect_true(!rephase && seq.phase == 1, "re-phase event lasts one cycle");
  endtask

  // Recovery from every state code, phase and miss value with every marker offset
  task automatic test_recovery();
    int injected;
    int first_marker;
    bit late;
    $display("test: recovery from arbitrary states");
    reset_both();
    for (int code = 0; code < 4; code++) begin
      for (int phase = 0; phase < 8; phase++) begin
        for (int miss = 0; miss < 2; miss++) begin
          for (int offset = 0; offset < 8; offset++) begin
            injected = cycle + 3;
            first_marker = injected + offset;
            lanes_aligned(first_marker);
            inject_state = 2'(code);
            inject_phase = phase;
            inject_miss = miss[0];
            inject_valid = RECORDS'(draw());
            inject_bank = RECORDS'(draw());
            inject_zero = RECORDS'(draw());
            inject_deskew = LANES'(draw());
            inject_deskew_previous = LANES'(draw());
            inject_seen = LANES'(draw());
            inject_phase_counted = below(8);
            inject_zero_pending = draw() % 2 == 1;
            inject_rephase = draw() % 2 == 1;

            // Relations between cycles do not hold across a deposit
            $assertoff(0, dut);
            steps(2);
            inject_next = 1;
            step();
            step();
            if (!(inject_state inside {SEQ_ACQUIRE, SEQ_RUN})) begin
              expect_true(
                  dut.state_q == SEQ_ACQUIRE || (offset == 1 && dut.state_q == SEQ_RUN && seq.phase == 0),
                  "illegal state goes to ACQUIRE");
            end
            $asserton(0, dut);
            while (cycle < injected + 32) begin
              step();
              late = cycle >= injected + RECOVERY_BOUND;
              if (late || (offset > 0 && cycle >= first_marker + 8)) begin
                expect_true(seq.run && seq.phase == PHASE_W'(phase_at(first_marker, cycle)),
                            $sformatf(
                            "aligned, state %0d phase %0d miss %0d marker offset %0d",
                            code,
                            phase,
                            miss,
                            offset
                            ));
              end
            end
          end
        end
      end
    end
  endtask

  // Deskew adjustment, a late lane, and the latest lane disappearing
  task automatic test_deskew_adjust();
    int start;
    $display("test: deskew adjustment");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(20);
    if (LANES < 3) begin
      // A single lane moving a word late re-phases and keeps deskew 0
      lane_start[0] = start + 1;
      steps(30);
      expect_true(deskew == '0, "single lane keeps deskew 0");
      expect_true(seq.phase == PHASE_W'(phase_at(start + 1, cycle)), "phase follows the lane");
      return;
    end

    // last lane one word early: deskew flips at the second such phase 0
    to_lane_start(0);
    steps(3);
    lane_start[LAST_LANE] = start - 1;
    to_lane_start(0);
    expect_true(deskew[LAST_LANE] == 0 && seq.phase == 0, "first early phase 0");
    steps(7);
    expect_true(deskew[LAST_LANE] == 0, "no change inside the frame");
    step();
    expect_true(deskew[LAST_LANE] == 1 && seq.phase == 0, "deskew flips at the second phase 0");

    // last lane back in line: late at deskew 1, flips back the same way
    steps(3);
    lane_start[LAST_LANE] = start;
    to_lane_start(0);
    expect_true(deskew[LAST_LANE] == 1, "first late phase 0");
    steps(8);
    expect_true(deskew[LAST_LANE] == 0 && seq.phase == 0, "deskew back to 0 at the second phase 0");

    // lane 0 a word late at deskew 0 moves the phase one cycle later
    steps(3);
    lane_start[0] = start + 1;
    to_lane_start(0);
    expect_true(!rephase && seq.phase == 1, "late lane marker is a miss");
    steps(8);
    expect_true(rephase && seq.phase == 0, "second miss re-phases to the late lane");
    expect_true(deskew == LANES'(3'b110), "the other lanes get deskew 1");

    // the latest lane disappears: phase moves a cycle earlier, deskews clear
    steps(3);
    lane_present[0] = 0;
    to_lane_start(1);
    expect_true(!rephase && seq.phase == 7, "remaining lanes mark phase 7, a miss");
    steps(8);
    expect_true(rephase && seq.phase == 0, "second miss moves the phase a cycle earlier");
    expect_true(deskew == '0, "deskews clear");
    steps(24);
    expect_true(seq.phase == PHASE_W'(phase_at(start, cycle)) && seq.run,
                "stays on the remaining lanes");
  endtask

  // A locked lane that is disabled is corrected as well
  task automatic test_disabled_deskew();
    int start;
    if (LANES < 2) return;
    $display("test: deskew of a disabled lane");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(20);

    // last lane disabled, then one word early
    enable_next[LAST_LANE] = 0;
    to_lane_start(0);
    steps(3);
    lane_start[LAST_LANE] = start - 1;
    to_lane_start(0);
    expect_true(deskew[LAST_LANE] == 0 && seq.phase == 0, "first early phase 0, lane disabled");
    steps(8);
    expect_true(deskew[LAST_LANE] == 1 && seq.phase == 0,
                "disabled lane's deskew flips at the second phase 0");

    // enabled again, it is in line and leaves the phase alone
    steps(3);
    enable_next[LAST_LANE] = 1;
    repeat (24) begin
      step();
      expect_true(!rephase && seq.phase == PHASE_W'(phase_at(start, cycle)),
                  "re-enabled lane keeps the phase");
    end
    expect_true(deskew[LAST_LANE] == 1, "re-enabled lane keeps deskew 1");
  endtask

  // Bank swap timing and banks in use
  task automatic test_swap();
    int start;
    int swap_at;
    bit old_bank;
    $display("test: bank swap");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(40);

    // request at phase 3: swap at the next phase 0
    do step(); while (seq.phase != 3);
    swap_next = 1;
    old_bank  = active_bank;
    step();
    expect_true(active_bank == old_bank && !swap_pending, "request cycle");
    step();
    expect_true(swap_pending && active_bank == old_bank, "pending after the request");
    do step(); while (seq.phase != 0);
    swap_at = cycle;
    expect_true(active_bank != old_bank && !swap_pending, "swap at the first phase 0");
    expect_true(seq.records[0].bank == active_bank, "new frame uses the new bank");
    expect_true(bank_in_use == 2'b11, "both banks in use after the swap");
    while (cycle < swap_at + 15) step();
    expect_true(bank_in_use == 2'b11, "old bank in use through 15 cycles after the swap");
    step();
    expect_true(bank_in_use[old_bank] == 0, "old bank free 16 cycles after the swap");

    // request at phase 7: swap in the next cycle
    do step(); while (seq.phase != 6);
    swap_next = 1;
    old_bank  = active_bank;
    step();
    step();
    expect_true(seq.phase == 0 && active_bank != old_bank,
                "request at phase 7 swaps at the next cycle");

    // request at phase 0: swap eight cycles later, two requests give one swap
    steps(30);
    do step(); while (seq.phase != 7);
    swap_next = 1;
    old_bank  = active_bank;
    step();
    swap_next = 1;
    step();
    expect_true(seq.phase == 1 && active_bank == old_bank, "request at phase 0 waits");
    steps(6);
    expect_true(seq.phase == 7 && active_bank == old_bank && swap_pending, "still pending");
    step();
    expect_true(seq.phase == 0 && active_bank != old_bank && !swap_pending,
                "one swap for two requests");

    // pending through a core reset, swap in the first cycle after it
    steps(30);
    do step(); while (seq.phase != 2);
    swap_next = 1;
    old_bank  = active_bank;
    step();
    core_reset_next = 1;
    steps(20);
    expect_true(swap_pending && active_bank == old_bank, "no swap while the core is in reset");
    core_reset_next = 0;
    step();
    expect_true(seq.phase == 0 && active_bank != old_bank,
                "swap in the first cycle after the core reset");
    steps(40);

    // configuration reset clears the pending swap and the bank
    do step(); while (seq.phase != 2);
    swap_next = 1;
    step();
    core_reset_next = 1;
    cfg_reset_next  = 1;
    steps(3);
    core_reset_next = 0;
    cfg_reset_next = 0;
    swap_next = 1;
    step();
    expect_true(!active_bank && !swap_pending, "configuration reset clears the bank state");
    do step(); while (seq.phase != 0);
    expect_true(active_bank, "request in the first cycle after the reset is taken");

    // swap in ACQUIRE
    for (int l = 0; l < LANES; l++) lane_present[l] = 0;
    resync_next = 1;
    steps(5);
    old_bank  = active_bank;
    swap_next = 1;
    do step(); while (seq.phase != 0);
    expect_true(!seq.run && active_bank != old_bank, "swap at phase 0 in ACQUIRE");
    expect_true(bank_in_use == (2'b01 << active_bank), "only the active bank in use in ACQUIRE");
  endtask

  // RESYNC and FRAME_ZERO
  task automatic test_commands();
    int start;
    $display("test: resync and frame zero");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(40);

    // resync at a marker: that marker is ignored, the next starts RUN
    do step(); while (seq.phase != 7);
    resync_next = 1;
    step();
    expect_true(!seq.run && valid_records() == 0, "resync cycle is ACQUIRE with no frames");
    steps(7);
    expect_true(!seq.run, "ACQUIRE until the next marker");
    step();
    expect_true(seq.run && seq.phase == 0 && seq.records[0].frame_zero, "next marker starts RUN");

    // resync between markers
    steps(3);
    resync_next = 1;
    step();
    expect_true(!seq.run && valid_records() == 0, "resync between markers");
    to_lane_start(0);
    expect_true(seq.run && seq.records[0].valid && seq.records[0].frame_zero, "re-acquired");

    // resync at the marker that would acquire: phase counts on, deskews stay
    steps(3);
    resync_next = 1;
    step();
    for (int l = 0; l < LANES; l++) lane_start[l] = start + 3;
    if (LANES >= 3) lane_start[MIDDLE_LANE] = start + 2;
    while (!(now_locked[0] && now_word[0] == 0)) step();
    resync_next = 1;
    step();
    expect_true(!seq.run && seq.phase == 3 && deskew == '0, "marker in the resync cycle ignored");
    steps(7);
    expect_true(!seq.run && seq.phase == 2, "phase counted through ACQUIRE");
    step();
    expect_true(seq.run && seq.phase == 0 && seq.records[0].frame_zero, "next marker acquires");
    if (LANES >= 3) expect_true(deskew == LANES'(3'b010), "deskews chosen at that marker");
    for (int l = 0; l < LANES; l++) lane_start[l] = start + 3;

    // frame zero between phase 0s
    steps(16);
    do step(); while (seq.phase != 2);
    zero_next = 1;
    do step(); while (seq.phase != 0);
    expect_true(seq.records[0].frame_zero && !seq.records[1].frame_zero,
                "next frame carries frame_zero");
    steps(8);
    expect_true(!seq.records[0].frame_zero && seq.records[1].frame_zero, "only that frame");

    // frame zero at phase 0
    do step(); while (seq.phase != 7);
    zero_next = 1;
    step();
    expect_true(seq.phase == 0 && seq.records[0].frame_zero,
                "frame starting with the pulse carries it");
  endtask

  // Single flipped copies never reach the outputs
  task automatic test_upsets();
    int start;
    $display("test: single upsets");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    steps(30);
    repeat (400) begin
      steps(1 + below(6));
      if (below(10) == 0) swap_next = 1;
      flip_next = 1;
      step();
    end
    steps(10);
  endtask

  // Random traffic against the model
  task automatic test_random();
    int start;
    $display("test: random traffic");
    reset_both();
    start = cycle + 4;
    lanes_aligned(start);
    repeat (RANDOM_CYCLES) begin
      int action = below(400);
      case (action)
        0: lane_present[below(LANES)] ^= 1;
        1: lane_start[below(LANES)] += 1;
        2: lane_start[below(LANES)] -= 1;
        3: begin
          for (int l = 0; l < LANES; l++) lane_start[l] = lane_start[0] + below(8);
        end
        4: enable_next[below(LANES)] ^= 1;
        5: resync_next = 1;
        6: zero_next = 1;
        7, 8: swap_next = 1;
        9: flip_next = 1;
        10: core_reset_next = 1;
        11: if (below(4) == 0) cfg_reset_next = 1;
        12: lanes_aligned(lane_start[0]);
        default: begin
          core_reset_next = core_reset_next && below(4) != 0;
          cfg_reset_next  = cfg_reset_next && below(2) != 0;
        end
      endcase
      step();
    end
    core_reset_next = 0;
    cfg_reset_next  = 0;
    steps(4);
  endtask

  initial begin
    // Both resets start high and fall only after a few cycles, so that every
    // flop sees a falling reset edge
    rst_n = 1'b1;
    rst_cfg_n = 1'b1;
    fcmd = '0;
    fcmd_next = '0;
    swap_request = 1'b0;
    config_q = '1;
    lane_status = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_start[l]   = 0;
      lane_present[l] = 0;
    end
    $assertoff(0, dut);
    repeat (POWER_UP_CYCLES) @(posedge clk);
    powering_up = 1'b0;
    step();
    $asserton(0, dut);

    test_acquire();
    test_acquire_deskew();
    test_miss_and_rephase();
    test_recovery();
    test_deskew_adjust();
    test_disabled_deskew();
    test_swap();
    test_commands();
    test_upsets();
    test_random();

    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $display("%0d acquires, %0d re-phases, %0d swaps", acquire_count, rephase_count, swap_count);
    $display("PASS: %0d checks over %0d cycles, %0d lanes", checks, cycle, LANES);
    $finish;
  end

endmodule
