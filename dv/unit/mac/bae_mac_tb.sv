// MAC array unit testbench with its own fixed-point reference
module bae_mac_tb;
  import bae_pkg::*;

  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned MAX_SLOTS = 1024;
  localparam int unsigned MAX_EPOCHS = 32;
  localparam int unsigned GAP_SLOTS = 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned REFERENCE_POSITIONS = (MAP_W / 2) * (MAP_H / 2);
  localparam int unsigned REFERENCE_OUTPUTS = FILTERS * REFERENCE_POSITIONS;
  localparam int unsigned CONV_ROWS = 2 * FILTERS;
  localparam int unsigned CONV_PARTS = REFERENCE_POSITIONS / CONV_PER_CYCLE;
  localparam int unsigned PHASE_LAST = (LATENTS > WORDS_PER_FRAME) ? 3 : 1;
  localparam int unsigned RECORD_LAST = (LATENTS > WORDS_PER_FRAME) ? 1 : 0;

  typedef enum logic [2:0] {
    WEIGHTS_RANDOM,
    WEIGHTS_SMALL,
    WEIGHTS_MAX,
    WEIGHTS_MIN,
    WEIGHTS_EXTREME,
    WEIGHTS_ALTERNATE
  } weights_e;

  typedef enum logic [2:0] {
    ACTS_RANDOM,
    ACTS_SPARSE,
    ACTS_SMALL,
    ACTS_FULL,
    ACTS_ZERO,
    ACTS_MIXED,
    ACTS_CORNER
  } acts_e;

  typedef enum logic {
    BANKS_ALTERNATE,
    BANKS_RANDOM
  } banks_e;

  typedef enum logic [2:0] {
    KIND_RANDOM,
    KIND_FULL_SCALE,
    KIND_ZERO,
    KIND_SHIFTS,
    KIND_GAPS,
    KIND_SIGNS,
    KINDS
  } kind_e;

  // Shifts are drawn from low to high
  typedef struct packed {
    weights_e   conv;
    weights_e   dense;
    logic [4:0] conv_shift_low;
    logic [4:0] conv_shift_high;
    logic [4:0] dense_shift_low;
    logic [4:0] dense_shift_high;
  } bank_plan_t;

  // Each run is one epoch of bank contents, closed by idle slots
  typedef struct packed {
    kind_e      kind;
    acts_e      acts;
    banks_e     banks;
    logic [7:0] frames;
    logic [6:0] valid_percent;
    logic [3:0] runs;
    bank_plan_t bank0;
    bank_plan_t bank1;
  } scenario_t;

  // Fields: kind, activations, banks, frames, percent valid, runs, then for each bank the conv and
  // dense weights and the conv and dense shift ranges
  localparam int unsigned SCENARIOS = 14;
  // verilog_format: off
  localparam scenario_t PLAN[SCENARIOS] = '{
      // All channels at full scale
      '{KIND_FULL_SCALE, ACTS_FULL, BANKS_ALTERNATE, 4, 100, 1,
        '{WEIGHTS_MAX, WEIGHTS_MAX, 0, 0, 0, 0},
        '{WEIGHTS_MAX, WEIGHTS_MIN, 0, 0, 0, 0}},
      '{KIND_FULL_SCALE, ACTS_FULL, BANKS_ALTERNATE, 4, 100, 1,
        '{WEIGHTS_MIN, WEIGHTS_MAX, 1, 1, 1, 1},
        '{WEIGHTS_EXTREME, WEIGHTS_EXTREME, 8, 8, 8, 8}},
      '{KIND_FULL_SCALE, ACTS_FULL, BANKS_ALTERNATE, 4, 100, 1,
        '{WEIGHTS_EXTREME, WEIGHTS_EXTREME, 9, 9, 12, 12},
        '{WEIGHTS_MAX, WEIGHTS_EXTREME, 10, 10, 31, 31}},
      // All-zero frames
      '{KIND_ZERO, ACTS_ZERO, BANKS_ALTERNATE, 6, 100, 1,
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 0, 0, 0, 0},
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 1, 1, 31, 31}},
      // Every pair of shifts 0, 1 and 31
      '{KIND_SHIFTS, ACTS_CORNER, BANKS_ALTERNATE, 8, 100, 1,
        '{WEIGHTS_SMALL, WEIGHTS_SMALL, 0, 0, 0, 0},
        '{WEIGHTS_RANDOM, WEIGHTS_SMALL, 0, 0, 1, 1}},
      '{KIND_SHIFTS, ACTS_CORNER, BANKS_ALTERNATE, 8, 100, 1,
        '{WEIGHTS_SMALL, WEIGHTS_SMALL, 0, 0, 31, 31},
        '{WEIGHTS_RANDOM, WEIGHTS_SMALL, 1, 1, 0, 0}},
      '{KIND_SHIFTS, ACTS_CORNER, BANKS_ALTERNATE, 8, 100, 1,
        '{WEIGHTS_SMALL, WEIGHTS_SMALL, 1, 1, 1, 1},
        '{WEIGHTS_RANDOM, WEIGHTS_SMALL, 1, 1, 31, 31}},
      '{KIND_SHIFTS, ACTS_CORNER, BANKS_ALTERNATE, 8, 100, 1,
        '{WEIGHTS_SMALL, WEIGHTS_SMALL, 31, 31, 0, 0},
        '{WEIGHTS_RANDOM, WEIGHTS_SMALL, 31, 31, 1, 1}},
      '{KIND_SHIFTS, ACTS_CORNER, BANKS_ALTERNATE, 8, 100, 1,
        '{WEIGHTS_SMALL, WEIGHTS_SMALL, 31, 31, 31, 31},
        '{WEIGHTS_RANDOM, WEIGHTS_SMALL, 0, 0, 0, 0}},
      // Weight signs that alternate from each latent, filter and input to the next
      '{KIND_SIGNS, ACTS_FULL, BANKS_ALTERNATE, 4, 100, 1,
        '{WEIGHTS_MAX, WEIGHTS_ALTERNATE, 0, 0, 10, 10},
        '{WEIGHTS_ALTERNATE, WEIGHTS_ALTERNATE, 6, 6, 8, 8}},
      '{KIND_SIGNS, ACTS_FULL, BANKS_ALTERNATE, 4, 100, 1,
        '{WEIGHTS_MAX, WEIGHTS_EXTREME, 0, 0, 12, 12},
        '{WEIGHTS_ALTERNATE, WEIGHTS_MIN, 4, 4, 0, 0}},
      '{KIND_SIGNS, ACTS_MIXED, BANKS_ALTERNATE, 16, 100, 2,
        '{WEIGHTS_ALTERNATE, WEIGHTS_ALTERNATE, 5, 9, 6, 11},
        '{WEIGHTS_ALTERNATE, WEIGHTS_ALTERNATE, 5, 9, 6, 11}},
      // Back-to-back random frames, banks alternating
      '{KIND_RANDOM, ACTS_MIXED, BANKS_ALTERNATE, 48, 100, 6,
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 5, 9, 6, 11},
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 5, 9, 6, 11}},
      // Idle slots between frames, banks at random
      '{KIND_GAPS, ACTS_MIXED, BANKS_RANDOM, 32, 70, 4,
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 0, 31, 0, 31},
        '{WEIGHTS_RANDOM, WEIGHTS_RANDOM, 0, 12, 0, 14}}
  };
  // verilog_format: on

  // Design under test
  logic                       clk;
  logic                       rst_n;
  bae_seq_t                   seq_next;
  bae_act_t    [CHANNELS-1:0] operand;
  bae_bank_t   [         1:0] bank;
  bae_latent_t [ LATENTS-1:0] latent;
  logic                       upset;

  bae_mac_array u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .seq_next_i(seq_next),
      .operand_i (operand),
      .bank_i    (mac_banks(bank)),
      .latent_o  (latent),
      .upset_o   (upset)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Plan: one entry per frame slot, bank contents per epoch
  int          slots;
  int          epochs;
  bit          slot_valid   [ MAX_SLOTS];
  bit          slot_bank    [ MAX_SLOTS];
  int          slot_epoch   [ MAX_SLOTS];
  kind_e       slot_kind    [ MAX_SLOTS];
  int          slot_act     [ MAX_SLOTS] [CHANNELS];
  int          expected     [ MAX_SLOTS] [ LATENTS];
  int          conv_weight  [MAX_EPOCHS] [       2] [FILTERS][             TAPS];
  int          dense_weight [MAX_EPOCHS] [       2] [LATENTS][REFERENCE_OUTPUTS];
  bit          slot_dropped [ MAX_SLOTS];
  int          conv_shift   [MAX_EPOCHS] [       2];
  int          dense_shift  [MAX_EPOCHS] [       2];

  // Seeded generator
  int unsigned random_state;

  function automatic int unsigned draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int draw_range(int low, int high);
    return low + int'(draw() % unsigned'(high - low + 1));
  endfunction

  // Alternating weights take their sign from the parity of their row and column, and one in four
  // is at the end of its range
  function automatic int draw_weight(weights_e mode, int parity);
    case (mode)
      WEIGHTS_SMALL: return draw_range(-3, 3);
      WEIGHTS_MAX: return 31;
      WEIGHTS_MIN: return -32;
      WEIGHTS_EXTREME: return (draw_range(0, 1) == 1) ? 31 : -32;
      WEIGHTS_ALTERNATE: begin
        if (draw_range(0, 3) == 0) return (parity == 0) ? 31 : -32;
        return (parity == 0) ? draw_range(1, 31) : draw_range(-32, -1);
      end
      default: return draw_range(-32, 31);
    endcase
  endfunction

  function automatic int draw_act(acts_e mode);
    case (mode)
      ACTS_SPARSE: return (draw_range(0, 99) < 70) ? 0 : draw_range(1, 255);
      ACTS_SMALL: return draw_range(0, 3);
      ACTS_FULL: return 255;
      ACTS_ZERO: return 0;
      default: return draw_range(0, 255);
    endcase
  endfunction

  // Reference model
  function automatic longint round_half_up(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic void compute_expected(int slot);
    int     epoch;
    int     b;
    int     conv_out[REFERENCE_OUTPUTS];
    longint sum;
    longint value;
    int     x;
    int     y;
    epoch = slot_epoch[slot];
    b = int'(slot_bank[slot]);

    for (int f = 0; f < FILTERS; f++) begin
      for (int oy = 0; oy < MAP_H / 2; oy++) begin
        for (int ox = 0; ox < MAP_W / 2; ox++) begin
          sum = 0;
          for (int ky = 0; ky < 3; ky++) begin
            for (int kx = 0; kx < 3; kx++) begin
              y = 2 * oy + ky - 1;
              x = 2 * ox + kx - 1;
              if (x >= 0 && y >= 0 && x < MAP_W && y < MAP_H) begin
                sum += longint'(conv_weight[epoch][b][f][ky*3+kx]) * slot_act[slot][y*MAP_W+x];
              end
            end
          end
          value = round_half_up((sum > 0) ? sum : 0, conv_shift[epoch][b]);
          conv_out[f*REFERENCE_POSITIONS+oy*(MAP_W/2)+ox] = (value > 255) ? 255 : int'(value);
        end
      end
    end

    for (int l = 0; l < LATENTS; l++) begin
      sum = 0;
      for (int o = 0; o < REFERENCE_OUTPUTS; o++) begin
        sum += longint'(dense_weight[epoch][b][l][o]) * conv_out[o];
      end
      value = round_half_up(sum, dense_shift[epoch][b]);
      expected[slot][l] = (value > 127) ? 127 : (value < -128) ? -128 : int'(value);
    end
  endfunction

  // Plan building
  function automatic void set_bank(int b, bank_plan_t plan);
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        conv_weight[epochs][b][f][t] = draw_weight(plan.conv, (f + t) % 2);
      end
    end
    for (int l = 0; l < LATENTS; l++) begin
      for (int o = 0; o < REFERENCE_OUTPUTS; o++) begin
        dense_weight[epochs][b][l][o] = draw_weight(plan.dense, (l + o) % 2);
      end
    end
    conv_shift[epochs][b]  = draw_range(int'(plan.conv_shift_low), int'(plan.conv_shift_high));
    dense_shift[epochs][b] = draw_range(int'(plan.dense_shift_low), int'(plan.dense_shift_high));
  endfunction

  function automatic void add_frames(int count, acts_e mode, banks_e banks, int valid_percent,
                                     kind_e kind);
    acts_e frame_mode;
    int    pick;
    for (int n = 0; n < count; n++) begin
      slot_valid[slots] = (draw_range(0, 99) < valid_percent);
      slot_bank[slots] = (banks == BANKS_ALTERNATE) ? n[0] : draw_range(0, 1) == 1;
      slot_epoch[slots] = epochs;
      slot_kind[slots] = kind;
      frame_mode = mode;
      pick = draw_range(0, 9);
      if (mode == ACTS_MIXED) begin
        case (pick)
          0: frame_mode = ACTS_ZERO;
          1, 2: frame_mode = ACTS_RANDOM;
          default: frame_mode = ACTS_SPARSE;
        endcase
      end else if (mode == ACTS_CORNER) begin
        frame_mode = (pick < 5) ? ACTS_SMALL : ACTS_SPARSE;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        slot_act[slots][c] = draw_act(frame_mode);
      end
      if (slot_valid[slots]) begin
        compute_expected(slots);
      end
      slots++;
    end
  endfunction

  // A bank may change only once the last frame that reads it is done, 24 cycles after that
  // frame's phase 0, so every epoch ends with idle slots.
  function automatic void close_epoch();
    for (int n = 0; n < GAP_SLOTS; n++) begin
      slot_valid[slots] = 1'b0;
      slot_bank[slots]  = 1'b0;
      slot_epoch[slots] = epochs;
      slot_kind[slots]  = KIND_GAPS;
      for (int c = 0; c < CHANNELS; c++) begin
        slot_act[slots][c] = draw_act(ACTS_RANDOM);
      end
      slots++;
    end
    epochs++;
  endfunction

  function automatic void build_plan();
    for (int i = 0; i < SCENARIOS; i++) begin
      for (int run = 0; run < int'(PLAN[i].runs); run++) begin
        set_bank(0, PLAN[i].bank0);
        set_bank(1, PLAN[i].bank1);
        add_frames(int'(PLAN[i].frames), PLAN[i].acts, PLAN[i].banks, int'(PLAN[i].valid_percent),
                   PLAN[i].kind);
        close_epoch();
      end
    end

    // Reset in mid-traffic, which drops every frame in flight as the sequencer would
    reset_cycle = -1;
    for (int n = 0; n < slots && reset_cycle < 0; n++) begin
      if (slot_kind[n] == KIND_RANDOM) reset_cycle = (n + 20) * int'(WORDS_PER_FRAME) + 5;
    end
    for (int n = 0; n < slots; n++) begin
      slot_dropped[n] = n * int'(WORDS_PER_FRAME) <= reset_cycle + int'(RESET_CYCLES)
          && n * int'(WORDS_PER_FRAME) + int'(LATENT_READY + WORDS_PER_FRAME) > reset_cycle;
    end

    // RESYNC-like drops: from the drop cycle on, every frame that started before it reads as not
    // valid, and the next frame follows at once. One falls at an odd phase in the random traffic,
    // the other in the cycle before a frame among the gaps would be complete.
    resync_cycle[0] = -1;
    resync_cycle[1] = -1;
    for (int n = 0; n < slots; n++) begin
      if (resync_cycle[0] < 0 && slot_kind[n] == KIND_RANDOM
          && n * int'(WORDS_PER_FRAME) > reset_cycle + 16 * int'(WORDS_PER_FRAME)) begin
        resync_cycle[0] = n * int'(WORDS_PER_FRAME) + 3;
      end
      if (resync_cycle[1] < 0 && slot_kind[n] == KIND_GAPS && slot_valid[n]
          && n * int'(WORDS_PER_FRAME) > reset_cycle) begin
        resync_cycle[1] = n * int'(WORDS_PER_FRAME) + int'(LATENT_READY) - 1;
      end
    end
    for (int n = 0; n < slots; n++) begin
      for (int r = 0; r < RESYNCS; r++) begin
        if (n * int'(WORDS_PER_FRAME) < resync_cycle[r]
            && n * int'(WORDS_PER_FRAME) + int'(LATENT_READY) >= resync_cycle[r]) begin
          slot_dropped[n] = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit resync_dropped(int slot, int c);
    for (int r = 0; r < RESYNCS; r++) begin
      if (resync_cycle[r] >= 0 && c >= resync_cycle[r]
          && slot * int'(WORDS_PER_FRAME) < resync_cycle[r]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drivers
  localparam int unsigned RESYNCS = 2;

  int cycle;
  int driven_epoch;
  int reset_cycle;
  int resync_cycle [RESYNCS];

  function automatic bae_bank_t pack_bank(int epoch, int b);
    bae_bank_t packed_bank;
    for (int c = 0; c < CHANNELS; c++) begin
      packed_bank.calib[c] = CALIB_W'(draw());
    end
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        packed_bank.conv[f][t] = WEIGHT_W'(conv_weight[epoch][b][f][t]);
      end
    end
    for (int l = 0; l < LATENTS; l++) begin
      for (int o = 0; o < REFERENCE_OUTPUTS; o++) begin
        packed_bank.dense[l][o] = WEIGHT_W'(dense_weight[epoch][b][l][o]);
      end
    end
    packed_bank.conv_shift  = SHIFT_W'(conv_shift[epoch][b]);
    packed_bank.dense_shift = SHIFT_W'(dense_shift[epoch][b]);
    return packed_bank;
  endfunction

  // Sequencer view of cycle c, as the stages saw it before their controls were registered
  function automatic bae_seq_t view(int c);
    int       slot;
    bae_seq_t result;
    bit       dropped;
    slot = c / WORDS_PER_FRAME;

    result = '0;
    result.run = 1'b1;
    result.phase = PHASE_W'(c % WORDS_PER_FRAME);
    for (int r = 0; r < RECORDS; r++) begin
      if (slot - r >= 0 && slot - r < slots) begin
        dropped = (slot_dropped[slot-r] && c >= reset_cycle) || resync_dropped(slot - r, c);
        result.records[r].valid = slot_valid[slot-r] && !dropped;
        result.records[r].bank = slot_bank[slot-r];
        result.records[r].frame_zero = 1'(draw());
      end
    end
    return result;
  endfunction

  // The stage controls are registered, so the array sees the view of the next cycle
  task automatic drive(int c);
    int slot;
    int operand_slot;
    slot = c / WORDS_PER_FRAME;

    seq_next <= view(c + 1);

    // Operand register holds frame m in cycles 8m + 9 to 8m + 16
    if (c >= int'(OPERAND_START)) begin
      operand_slot = (c - int'(OPERAND_START)) / WORDS_PER_FRAME;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        operand[ch] <= (operand_slot < slots) ? ACT_W'(slot_act[operand_slot][ch]) : ACT_W'(draw());
      end
    end

    if (slot < slots && slot_epoch[slot] != driven_epoch) begin
      driven_epoch = slot_epoch[slot];
      bank[0] <= pack_bank(driven_epoch, 0);
      bank[1] <= pack_bank(driven_epoch, 1);
    end
  endtask

  always @(negedge clk) begin
    if (cycle == reset_cycle) rst_n = 1'b0;
    if (cycle == reset_cycle + int'(RESET_CYCLES)) rst_n = 1'b1;
  end

  // Upsets in the stage controls: one copy of one control group flipped
  // every FLIP_PERIOD cycles, away from the reset. The voters must hide each
  // flip, and upset_o must flag exactly the cycles that hold one.
  localparam int unsigned FLIP_PERIOD = 13;
  localparam int unsigned FLIP_TARGETS = 9;

  int flips;
  int flip_cycle = -1;
  int upset_errors;

  task automatic flip(int target);
    int row;
    int part;
    row  = flips % CONV_ROWS;
    part = flips % CONV_PARTS;

    case (target)
      0: u_dut.u_conv_layer.u_issue_select.g_copy[0].u_copy.q_q[row] ^= 1'b1;
      1: u_dut.u_conv_layer.g_slot[1].u_issue_operand.g_copy[1].u_copy.q_q[part] ^= 1'b1;
      2: u_dut.u_conv_layer.g_issue_gate[0].u_issue.g_enable.u_enable.g_copy[2].u_copy.q_q ^= 1'b1;
      3: u_dut.u_conv_layer.u_result_bank.g_copy[0].u_copy.q_q ^= 1'b1;
      4: u_dut.u_conv_layer.u_tree.g_enable.u_enable.g_copy[2].u_copy.q_q ^= 1'b1;
      5: u_dut.u_dense_layer.g_phase[0].u_phase.g_copy[1].u_copy.q_q[flips%8] ^= 1'b1;
      6: u_dut.u_dense_layer.g_record[0].u_record.g_copy[2].u_copy.q_q[flips%6] ^= 1'b1;
      7: u_dut.u_dense_layer.g_phase[PHASE_LAST].u_phase.g_copy[0].u_copy.q_q[flips%8] ^= 1'b1;
      default:
      u_dut.u_dense_layer.g_record[RECORD_LAST].u_record.g_copy[1].u_copy.q_q[(flips+3)%6] ^= 1'b1;
    endcase
  endtask

  always @(posedge clk) begin
    #1;
    if (rst_n && cycle >= int'(WORDS_PER_FRAME) && cycle % FLIP_PERIOD == 5
        && (cycle < reset_cycle - 8 || cycle > reset_cycle + int'(RESET_CYCLES) + 8)) begin
      flip(flips % FLIP_TARGETS);
      flips++;
      flip_cycle = cycle;
    end
  end

  always @(negedge clk) begin
    if (rst_n && cycle >= 0 && upset != (cycle == flip_cycle)) begin
      upset_errors++;
      if (upset_errors <= 10) begin
        $display("ERROR cycle %0d: upset_o is %b, flip in this cycle %b", cycle, upset,
                 cycle == flip_cycle);
      end
    end
  end

  // Upsets in the datapath: a flipped live flag, a missed or an extra edge of
  // one clock gate of the issue, tree or accumulator stage at ages 20 to 26 of
  // a frame, and flips in the late weight copy and the latent shift copy while
  // they are read. Each may spoil only one frame, and every later frame must
  // be exact.
  localparam int unsigned INJECT_PERIOD = 128;
  localparam int unsigned INJECT_KINDS = 10;
  localparam int unsigned MAX_INJECTIONS = 64;
  localparam int unsigned FRAME_SPAN = LATENT_READY + WORDS_PER_FRAME;

  int injections;
  int inject_cycle[MAX_INJECTIONS];
  int inject_kind[MAX_INJECTIONS];
  bit slot_errored[MAX_SLOTS];

  function automatic bit inject_allowed(int c);
    for (int r = 0; r < RESYNCS; r++) begin
      if (c > resync_cycle[r] - int'(FRAME_SPAN) && c < resync_cycle[r] + int'(FRAME_SPAN))
        return 0;
    end
    return rst_n && c > int'(FRAME_SPAN) && injections < int'(MAX_INJECTIONS)
        && (c < reset_cycle - int'(FRAME_SPAN) || c > reset_cycle + int'(RESET_CYCLES + FRAME_SPAN))
        && c < (slots - 4) * int'(WORDS_PER_FRAME);
  endfunction

  // Age within the frame, 20 to 26, and the kind turn with each injection
  function automatic bit inject_due(int c);
    return c % INJECT_PERIOD == 20 + (c / INJECT_PERIOD) % 7 && inject_allowed(c);
  endfunction

  // Gate edges: the latch is overwritten while the clock is low, just before
  // the edge that ends the cycle, and follows its enable again afterwards
  always @(negedge clk) begin
    #(CLOCK_PERIOD / 2 - 1);
    if (inject_due(cycle)) begin
      case (injections % INJECT_KINDS)
        2: u_dut.u_dense_layer.g_issue_gate[5].u_issue.u_gate.enable_latched = 1'b0;
        3: u_dut.u_dense_layer.g_issue_gate[1].u_issue.u_gate.enable_latched = 1'b1;
        4: u_dut.u_dense_layer.g_tree_gate[2].u_tree.u_gate.enable_latched = 1'b0;
        5: u_dut.u_dense_layer.g_tree_gate[7].u_tree.u_gate.enable_latched = 1'b1;
        6: u_dut.u_dense_layer.g_acc_gate[4].u_acc.u_gate.enable_latched = 1'b0;
        7: u_dut.u_dense_layer.g_acc_gate[0].u_acc.u_gate.enable_latched = 1'b1;
        default: ;
      endcase
    end
  end

  // Flags and copies are flipped at the start of the cycle
  always @(posedge clk) begin
    #1;
    if (inject_due(cycle)) begin
      case (injections % INJECT_KINDS)
        0: u_dut.u_dense_layer.g_issue_gate[3].u_issue.g_live.live_q ^= 1'b1;
        1: u_dut.u_dense_layer.g_tree_gate[6].u_tree.g_live.live_q ^= 1'b1;
        8: u_dut.u_dense_layer.g_late[0].u_late.group_q[injections%WEIGHT_W] ^= 1'b1;
        9: u_dut.u_dense_layer.u_latent_shift.group_q[injections%2] ^= 1'b1;
        default: ;
      endcase
    end
  end

  // Counted once both blocks above have acted on the cycle. The RTL
  // assertions describe an undisturbed datapath, so they rest until the frames
  // in flight are out.
  int assertions_back = -100;

  always @(negedge clk) begin
    #(CLOCK_PERIOD / 2 - 1);
    #0.5;
    if (inject_due(cycle)) begin
      inject_cycle[injections] = cycle;
      inject_kind[injections]  = injections % INJECT_KINDS;
      injections++;
      assertions_back = cycle + int'(FRAME_SPAN);
    end
  end

  always @(posedge clk) begin
    if (inject_due(cycle + 1)) $assertoff;
    if (cycle == assertions_back) $asserton;
  end

  // Checker
  int checked[KINDS];
  int checked_cycles;
  int errors;
  int latents_high;
  int latents_low;
  int latents_zero;
  int latents_inside;

  // Latent k of each half is held for eight cycles from FIRST_READY + k, and all of them in
  // cycle LATENT_READY of the frame
  localparam int FIRST_READY = int'(LATENT_READY) - int'(WORDS_PER_FRAME) + 1;

  always @(negedge clk) begin
    int          slot;
    int          step;
    bae_latent_t observed;
    if (rst_n && cycle >= int'(LATENT_READY)
        && (cycle - int'(LATENT_READY)) % WORDS_PER_FRAME == 0) begin
      slot = (cycle - int'(LATENT_READY)) / WORDS_PER_FRAME;
      if (slot < slots && slot_valid[slot] && !slot_dropped[slot]) begin
        checked[slot_kind[slot]]++;
        for (int l = 0; l < LATENTS; l++) begin
          case (expected[slot][l])
            127: latents_high++;
            -128: latents_low++;
            0: latents_zero++;
            default: latents_inside++;
          endcase
        end
      end
    end
    for (int l = 0; l < LATENTS; l++) begin
      step = l % int'(WORDS_PER_FRAME);
      if (rst_n && cycle >= FIRST_READY + step) begin
        slot = (cycle - FIRST_READY - step) / WORDS_PER_FRAME;
        if (slot < slots && slot_valid[slot] && !slot_dropped[slot]) begin
          checked_cycles++;
          observed = latent[l];
          if ($isunknown(observed) || int'(observed) != expected[slot][l]) begin
            errors++;
            slot_errored[slot] = 1'b1;
            if (errors <= 10) begin
              $display("ERROR cycle %0d slot %0d latent %0d: got %0d, expected %0d", cycle, slot,
                       l, observed, expected[slot][l]);
            end
          end
        end
      end
    end
  end

  // Every frame that differs must lie in the window of one injection, and no
  // injection may spoil more than one frame
  task automatic check_injections();
    int spoiled;
    int effective;
    bit covered;
    effective = 0;
    for (int i = 0; i < injections; i++) begin
      spoiled = 0;
      for (int n = 0; n < slots; n++) begin
        if (slot_errored[n] && n * int'(WORDS_PER_FRAME) <= inject_cycle[i]
            && n * int'(WORDS_PER_FRAME) + int'(FRAME_SPAN) > inject_cycle[i]) begin
          spoiled++;
          $display("injection of kind %0d in cycle %0d: frame %0d differs", inject_kind[i],
                   inject_cycle[i], n);
        end
      end
      effective += int'(spoiled > 0);
      if (spoiled > 1) begin
        $fatal(1, "FAIL: injection of kind %0d in cycle %0d spoiled %0d frames", inject_kind[i],
               inject_cycle[i], spoiled);
      end
    end
    for (int n = 0; n < slots; n++) begin
      covered = 0;
      for (int i = 0; i < injections; i++) begin
        covered |= n * int'(WORDS_PER_FRAME) <= inject_cycle[i]
            && n * int'(WORDS_PER_FRAME) + int'(FRAME_SPAN) > inject_cycle[i];
      end
      if (slot_errored[n] && !covered) $fatal(1, "FAIL: frame %0d differs with no upset", n);
    end
    $display("datapath upsets: %0d injected, %0d spoiled one frame, %0d latent mismatches",
             injections, effective, errors);
    if (injections < int'(INJECT_KINDS)) $fatal(1, "FAIL: only %0d datapath upsets", injections);
    if (effective == 0) $fatal(1, "FAIL: no datapath upset was seen");
  endtask

  // Sequence
  initial begin
    int seed;
    int valid_slots;
    int dropped_slots;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'h9E37_79B9 ^ unsigned'(seed);
    void'(draw());
    slots  = 0;
    epochs = 0;
    build_plan();

    // The flops start from random values. Reset is held released for a few
    // cycles and then asserted, so it has a falling edge wherever it starts,
    // and the assertions wait for it.
    $assertoff;
    rst_n = 1'b1;
    operand = '0;
    bank[0] = pack_bank(0, 0);
    bank[1] = pack_bank(0, 1);
    cycle = -1;
    driven_epoch = 0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b0;
    $asserton;
    seq_next = view(0);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < slots * int'(WORDS_PER_FRAME) + int'(LATENT_READY) + 8; c++) begin
      @(posedge clk);
      cycle <= c;
      drive(c);
    end
    @(posedge clk);

    valid_slots   = 0;
    dropped_slots = 0;
    for (int s = 0; s < slots; s++) begin
      valid_slots += int'(slot_valid[s] && !slot_dropped[s]);
      dropped_slots += int'(slot_valid[s] && slot_dropped[s]);
    end
    $display("seed %0d, %0d slots, %0d valid frames, %0d dropped by the reset at cycle %0d", seed,
             slots, valid_slots, dropped_slots, reset_cycle);
    $display("drops of the frames in flight at cycles %0d and %0d", resync_cycle[0],
             resync_cycle[1]);
    if (dropped_slots == 0) $fatal(1, "FAIL: the reset hit no frame in flight");
    if (resync_cycle[0] < 0 || resync_cycle[1] < 0) $fatal(1, "FAIL: a drop found no place");
    $display("frames checked: random %0d, full scale %0d, all zero %0d, shift corners %0d",
             checked[KIND_RANDOM], checked[KIND_FULL_SCALE], checked[KIND_ZERO],
             checked[KIND_SHIFTS]);
    $display("frames checked: gaps %0d, sign corners %0d", checked[KIND_GAPS], checked[KIND_SIGNS]);
    $display("latents checked: %0d at 127, %0d at -128, %0d zero, %0d in between", latents_high,
             latents_low, latents_zero, latents_inside);
    if (latents_high == 0 || latents_low == 0 || latents_zero == 0 || latents_inside == 0) begin
      $fatal(1, "FAIL: a latent range was never checked");
    end
    if (checked_cycles != valid_slots * int'(WORDS_PER_FRAME * LATENTS)) begin
      $fatal(1, "FAIL: %0d latent cycles checked, %0d expected", checked_cycles,
             valid_slots * int'(WORDS_PER_FRAME * LATENTS));
    end
    for (int k = 0; k < KINDS; k++) begin
      if (checked[k] == 0) $fatal(1, "FAIL: no frame of kind %0d checked", k);
    end
    $display("control upsets: %0d flips, %0d upset_o errors", flips, upset_errors);
    if (flips == 0) $fatal(1, "FAIL: no control upset was made");
    if (upset_errors != 0) $fatal(1, "FAIL: upset_o wrong in %0d cycles", upset_errors);
    check_injections();
    $display("PASS");
    $finish;
  end

endmodule
