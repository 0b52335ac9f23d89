`include "bae_assert.svh"

// Convolution layer of the MAC array. The operand register holds the channel map for a whole
// frame, and each cycle the layer computes the P conv outputs of one filter, so a slot reads a
// fixed channel (one of two in the small build) while its weight follows the filter. Slots that
// only ever read the padding are not built, and a slot whose activation is zero, or whose frame is
// not valid, holds both operands at zero. The products are summed in the cycle they are formed and
// requantized in the next, so the pipeline registers hold sums and activations. Every control is
// decoded from the sequencer's next view and sits one cycle later in a triplicated register beside
// its loads, and each pipeline register group sits behind a clock gate of its own that opens for
// valid frames only.
module bae_conv_layer
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_next_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [CHANNELS-1:0] operand_i,
    input bae_weight_t [1:0][FILTERS-1:0][TAPS-1:0] weight_i,
    input bae_shift_t [1:0] shift_i,
    input logic [WORDS_PER_FRAME-1:0] phase_i,
    output bae_act_t [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] activation_o,
    output logic [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] nonzero_o,
    output logic upset_o
);

  // Each filter's positions are split into PARTS sets of P
  localparam int unsigned PARTS = POSITIONS / CONV_PER_CYCLE;
  localparam int unsigned PART_BITS = $clog2(PARTS);
  localparam int unsigned ROWS = 2 * FILTERS;
  localparam int unsigned ROW_W = TAPS * WEIGHT_W;
  localparam int unsigned TREE_STAGE = CONV_ISSUE_START + 1;
  localparam int unsigned RESULT_STAGE = CONV_RESULT_START - 1;
  localparam bae_seq_t RESET_VIEW = '0;

  // Clock gates of the sum registers. Three slots at most share a gate, so
  // that a gate finds all of its slots idle often.
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned GATE_FLOPS = 256;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned SLOTS_PER_GATE = group_size(CONV_PER_CYCLE, 1, 3);
  localparam int unsigned ISSUE_GATES = (CONV_PER_CYCLE + SLOTS_PER_GATE - 1) / SLOTS_PER_GATE;

  typedef logic [ROW_W-1:0] row_t;

  // Channel under a tap, or -1 in the padding
  function automatic int tap_channel(input int unsigned position, input int unsigned tap);
    int x;
    int y;
    x = 2 * int'(position % CONV_W) + int'(tap % 3) - 1;
    y = 2 * int'(position / CONV_W) + int'(tap / 3) - 1;
    if (x < 0 || y < 0 || x >= int'(MAP_W) || y >= int'(MAP_H)) return -1;
    return y * int'(MAP_W) + x;
  endfunction

  function automatic bit slot_built(input int unsigned slot, input int unsigned tap);
    for (int unsigned part = 0; part < PARTS; part++) begin
      if (tap_channel(part * CONV_PER_CYCLE + slot, tap) >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // We shift by s - 1, add one and drop one more bit. That equals
  // (r + 2^(s-1)) >> s for every s from 1 to 31 without a 32-bit adder.
  function automatic bae_act_t requantize(input bae_conv_acc_t sum, input bae_shift_t shift);
    logic [CONV_ACC_W-1:0] positive;
    logic [CONV_ACC_W-1:0] rounded;
    positive = sum[CONV_ACC_W-1] ? '0 : sum;
    if (shift == '0) begin
      rounded = positive;
    end else begin
      rounded = ((positive >> (shift - 1'b1)) + 1'b1) >> 1;
    end
    return (rounded > CONV_ACC_W'({ACT_W{1'b1}})) ? '1 : rounded[ACT_W-1:0];
  endfunction

  // Weight row of each bank and filter, one-hot, none for a frame that is not valid
  function automatic logic [ROWS-1:0] row_select(input bae_seq_t view);
    int unsigned filter;
    filter = int'(stage_step(view, CONV_ISSUE_START)) >> PART_BITS;
    row_select = '0;
    if (stage_record(view, CONV_ISSUE_START).valid) begin
      row_select[int'(stage_record(view, CONV_ISSUE_START).bank)*FILTERS+filter] = 1'b1;
    end
  endfunction

  // Position set of each slot, one-hot, none for a frame that is not valid
  function automatic logic [PARTS-1:0] part_select(input bae_seq_t view);
    part_select = '0;
    if (stage_record(view, CONV_ISSUE_START).valid) begin
      part_select[int'(stage_step(view, CONV_ISSUE_START))%PARTS] = 1'b1;
    end
  endfunction

  // Current view, rebuilt for the assertions
`ifdef BAE_ASSERTIONS_ON
  bae_seq_t view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= RESET_VIEW;
    end else begin
      view_q <= seq_next_i;
    end
  end

  logic                      view_valid;
  logic                      view_bank;
  logic        [PHASE_W-1:0] view_step;
  bae_weight_t [   TAPS-1:0] view_weight_row;

  assign view_valid = stage_record(view_q, CONV_ISSUE_START).valid;
  assign view_bank = stage_record(view_q, CONV_ISSUE_START).bank;
  assign view_step = stage_step(view_q, CONV_ISSUE_START);
  assign view_weight_row = weight_i[view_bank][int'(view_step)>>PART_BITS];

  logic view_tree_valid;
  logic view_tree_bank;

  assign view_tree_valid = stage_record(view_q, TREE_STAGE).valid;
  assign view_tree_bank  = stage_record(view_q, TREE_STAGE).bank;
`endif

  // Weight row
  logic        [ROWS-1:0] row_select_d;
  logic        [ROWS-1:0] row_select_q;
  logic                   select_mismatch;
  row_t        [ROWS-1:0] row_bits;
  row_t                   row_selected;
  bae_weight_t [TAPS-1:0] weight_row;

  assign row_select_d = row_select(seq_next_i);

  bae_tmr_reg #(
      .WIDTH      (ROWS),
      .RESET_VALUE(row_select(RESET_VIEW))
  ) u_issue_select (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (row_select_d),
      .q_o       (row_select_q),
      .mismatch_o(select_mismatch)
  );

  // Rows are bank-major, so row index is bank * FILTERS + filter
  assign row_bits = weight_i;

  always_comb begin
    row_selected = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_selected |= row_bits[r] & {ROW_W{row_select_q[r]}};
    end
    weight_row = row_selected;
  end

  // Multiplier slots
  logic        [         PARTS-1:0]           part_select_d;
  logic        [CONV_PER_CYCLE-1:0]           slot_mismatch;
  bae_act_t    [CONV_PER_CYCLE-1:0][TAPS-1:0] tap_activation;
  bae_weight_t [CONV_PER_CYCLE-1:0][TAPS-1:0] tap_weight;
  logic        [CONV_PER_CYCLE-1:0][TAPS-1:0] tap_live;

  assign part_select_d = part_select(seq_next_i);

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_slot
    logic [PARTS-1:0] part_select_q;

    bae_tmr_reg #(
        .WIDTH      (PARTS),
        .RESET_VALUE(part_select(RESET_VIEW))
    ) u_issue_operand (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (part_select_d),
        .q_o       (part_select_q),
        .mismatch_o(slot_mismatch[j])
    );

    for (genvar t = 0; t < TAPS; t++) begin : g_tap
      if (slot_built(j, t)) begin : g_multiplier
        bae_act_t    [PARTS-1:0] candidate;
        bae_act_t                activation;
        logic                    active;
        bae_weight_t             weight;

        for (genvar g = 0; g < PARTS; g++) begin : g_part
          localparam int CHANNEL = tap_channel(g * CONV_PER_CYCLE + j, t);
          if (CHANNEL < 0) begin : g_outside
            assign candidate[g] = '0;
          end else begin : g_channel
            assign candidate[g] = operand_i[CHANNEL];
          end
        end

        // Operand isolation, also for frames that are not valid. The part
        // select is empty then, so the activation is already zero.
        always_comb begin
          activation = '0;
          for (int unsigned g = 0; g < PARTS; g++) begin
            activation |= candidate[g] & {ACT_W{part_select_q[g]}};
          end
        end

        assign active = |activation;
        assign weight = active ? weight_row[t] : '0;
        assign tap_activation[j][t] = activation;
        assign tap_weight[j][t] = weight;
        assign tap_live[j][t] = active;

`ifdef BAE_ASSERTIONS_ON
        bae_act_t view_activation;
        logic     view_idle;

        assign view_activation = candidate[int'(view_step)%PARTS];
        assign view_idle = view_activation == '0;
`endif

        `BAE_ASSERT(a_operands_held,
                    (view_idle && $past(view_idle)) |-> $stable({activation, weight}), clk_i,
                    rst_ni)
        `BAE_ASSERT(a_operands_idle, (!view_valid || view_idle) |-> {activation, weight} == '0,
                    clk_i, rst_ni)
        `BAE_ASSERT(a_operands_follow_view,
                    (view_valid && !view_idle) |->
                        activation == view_activation && weight == view_weight_row[t],
                    clk_i, rst_ni)
      end else begin : g_padding
        assign tap_activation[j][t] = '0;
        assign tap_weight[j][t] = '0;
        assign tap_live[j][t] = 1'b0;
      end
    end

    `BAE_ASSERT(a_part_follows_view, part_select_q == part_select(view_q), clk_i, rst_ni)
  end

  // Products and their sums, one MAC row per slot. A slot of the small build reads two channels
  // in turn, so its activation changes every cycle and its row takes the plain products.
  logic                               issue_valid_d;
  logic          [   ISSUE_GATES-1:0] issue_mismatch;
  logic          [   ISSUE_GATES-1:0] issue_live_q;
  logic          [CONV_PER_CYCLE-1:0] slot_live;
  bae_conv_acc_t [CONV_PER_CYCLE-1:0] sum_d;
  bae_conv_acc_t [CONV_PER_CYCLE-1:0] sum_q;

  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_sum_slot
    bae_mac_row #(
        .LEAVES        (TAPS),
        .SUM_W         (CONV_ACC_W),
        .PICK_MULTIPLES(PARTS == 1)
    ) u_sum (
        .activation_i(tap_activation[j]),
        .weight_i    (tap_weight[j]),
        .sum_o       (sum_d[j])
    );
  end

  assign issue_valid_d = stage_record(seq_next_i, CONV_ISSUE_START).valid;

  for (genvar k = 0; k < ISSUE_GATES; k++) begin : g_issue_gate
    localparam int unsigned FIRST = k * SLOTS_PER_GATE;
    localparam int unsigned COUNT = group_count(k, SLOTS_PER_GATE, CONV_PER_CYCLE);

    // Read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    logic enable;
    // verilator lint_on UNUSEDSIGNAL

    // Slots whose taps all read zero are skipped
    bae_gated_group #(
        .WIDTH       (COUNT * CONV_ACC_W),
        .ENABLE_RESET(stage_record(RESET_VIEW, CONV_ISSUE_START).valid),
        .LIVE_FLAG   (1'b1)
    ) u_issue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (issue_valid_d),
        .condition_i(|tap_live[FIRST+:COUNT]),
        .d_i        (sum_d[FIRST+:COUNT]),
        .q_o        (sum_q[FIRST+:COUNT]),
        .enable_o   (enable),
        .live_o     (issue_live_q[k]),
        .mismatch_o (issue_mismatch[k])
    );

    assign slot_live[FIRST+:COUNT] = {COUNT{issue_live_q[k]}};

    `BAE_ASSERT(a_enable_follows_view, enable == view_valid, clk_i, rst_ni)
  end

  // ReLU and requantization with the shift of the frame's bank
  logic                            tree_valid_d;
  // verilator lint_off UNUSEDSIGNAL
  logic                            tree_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                            tree_mismatch;
  logic                            tree_live_q;
  logic                            tree_bank_d;
  logic                            tree_bank;
  logic                            bank_mismatch;
  bae_shift_t                      tree_shift;
  bae_act_t   [CONV_PER_CYCLE-1:0] requantized_d;
  bae_act_t   [CONV_PER_CYCLE-1:0] requantized_q;

  assign tree_valid_d = stage_record(seq_next_i, TREE_STAGE).valid;
  assign tree_bank_d  = stage_record(seq_next_i, TREE_STAGE).bank;

  bae_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(stage_record(RESET_VIEW, TREE_STAGE).bank)
  ) u_result_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (tree_bank_d),
      .q_o       (tree_bank),
      .mismatch_o(bank_mismatch)
  );

  always_comb begin
    tree_shift = shift_i[tree_bank];
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      requantized_d[j] = requantize(slot_live[j] ? sum_q[j] : '0, tree_shift);
    end
  end

  bae_gated_group #(
      .WIDTH       ($bits(requantized_q)),
      .ENABLE_RESET(stage_record(RESET_VIEW, TREE_STAGE).valid),
      .LIVE_FLAG   (1'b1)
  ) u_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_d_i (tree_valid_d),
      .condition_i(|issue_live_q),
      .d_i        (requantized_d),
      .q_o        (requantized_q),
      .enable_o   (tree_valid),
      .live_o     (tree_live_q),
      .mismatch_o (tree_mismatch)
  );

  // Activations and their nonzero flags, zero if the requantization was skipped
  bae_act_t [CONV_PER_CYCLE-1:0] activation_d;
  logic     [CONV_PER_CYCLE-1:0] nonzero_d;

  always_comb begin
    for (int unsigned j = 0; j < CONV_PER_CYCLE; j++) begin
      activation_d[j] = tree_live_q ? requantized_q[j] : '0;
      nonzero_d[j] = |activation_d[j];
    end
  end

  // The dense layer multiplies each group's activations for a whole frame slot and gates its
  // weights with the flags, so both are held here. Each group loads in the phase of its step,
  // a voted line of the dense layer, also for a frame that is not valid, whose tree was skipped
  // and so loads zeros. A group that holds zeros and would load zeros again is not clocked.
  logic [WORDS_PER_FRAME-1:0] result_load;
  logic [WORDS_PER_FRAME-1:0] result_change;

  for (genvar g = 0; g < WORDS_PER_FRAME; g++) begin : g_result
    assign result_load[g]   = phase_i[(RESULT_STAGE+g)%WORDS_PER_FRAME];
    assign result_change[g] = (|nonzero_d) || (|nonzero_o[g]);

    bae_gated_group #(
        .WIDTH   ($bits(activation_d) + $bits(nonzero_d)),
        .ENABLE_W(0)
    ) u_result (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(result_load[g] && result_change[g]),
        .d_i        ({activation_d, nonzero_d}),
        .q_o        ({activation_o[g], nonzero_o[g]}),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .live_o     (),
        .mismatch_o ()
        // verilator lint_on PINCONNECTEMPTY
    );

    `BAE_ASSERT(a_result_in_step, result_load[g] == (int'(stage_step(view_q, RESULT_STAGE)) == g),
                clk_i, rst_ni)
  end

  assign upset_o = select_mismatch || (|slot_mismatch) || (|issue_mismatch) || tree_mismatch ||
      bank_mismatch;

  // Assertions
  `BAE_ASSERT_INIT(a_parts_fill_positions, PARTS * CONV_PER_CYCLE == POSITIONS)
  `BAE_ASSERT_INIT(a_parts_power_of_two, PARTS == (1 << PART_BITS))
  `BAE_ASSERT_INIT(a_filters_fill_frame, FILTERS * PARTS == WORDS_PER_FRAME)
  `BAE_ASSERT_INIT(a_sum_fits, CONV_ACC_W >= PRODUCT_W + $clog2(TAPS))
  `BAE_ASSERT_INIT(a_gates_small, SLOTS_PER_GATE * CONV_ACC_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_gates_cover_slots, (ISSUE_GATES - 1) * SLOTS_PER_GATE < CONV_PER_CYCLE)
  `BAE_ASSERT_INIT(a_tree_gate_small, CONV_PER_CYCLE * ACT_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_result_gate_small, CONV_PER_CYCLE * (ACT_W + 1) <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_reset_view_idle, row_select(RESET_VIEW) == '0)


  for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_skip
    `BAE_ASSERT(a_skipped_slot_zero, !(|tap_live[j]) |-> sum_d[j] == '0, clk_i, rst_ni)
  end

  // Each control holds the decode of the current view
  `BAE_ASSERT(a_select_follows_view, row_select_q == row_select(view_q), clk_i, rst_ni)
  `BAE_ASSERT(a_tree_follows_view, tree_valid == view_tree_valid, clk_i, rst_ni)
  `BAE_ASSERT(a_tree_bank_follows_view, tree_bank == view_tree_bank, clk_i, rst_ni)

endmodule
