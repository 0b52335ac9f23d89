`include "bae_assert.svh"

// Dense layer of the MAC array. The conv layer hands over one register of P activations per group
// g, held for a frame slot, and in step k of its group each of the P multipliers of a half
// multiplies its activation with the weight of latent k. Position q = g + k counts the cycles from
// the frame's first dense step, so the eight groups cover every latent once per cycle. Each row (one
// group and half) sums its products in a P-input tree, and a rotating select routes the eight row
// sums of a half into the accumulators of its latents, each of which restarts with group 0 and is
// rounded into its latent register one cycle after group 7. Positions after the bank-in-use window
// read a copy of their weights taken in its last cycle, and the dense shift is copied earlier too,
// so no bank is read after that window. Every control is decoded from the sequencer's next view
// into triplicated registers beside their loads, and every pipeline register group sits behind a
// gate of its own.
module bae_dense_layer
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the phase and the bank and valid bits of a few records are read
    // verilator lint_off UNUSEDSIGNAL
    input bae_seq_t seq_next_i,
    // verilator lint_on UNUSEDSIGNAL
    input bae_act_t [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] activation_i,
    input logic [WORDS_PER_FRAME-1:0][CONV_PER_CYCLE-1:0] nonzero_i,
    input bae_weight_t [1:0][LATENTS-1:0][CONV_OUTPUTS-1:0] weight_i,
    input bae_shift_t [1:0] shift_i,
    output bae_latent_t [LATENTS-1:0] latent_o,
    output logic upset_o
);

  // Tree shape
  localparam int unsigned TREE_LEVELS = $clog2(CONV_PER_CYCLE);
  localparam int unsigned FIRST_LEVELS = (TREE_LEVELS < 2) ? TREE_LEVELS : 2;
  localparam int unsigned PARTIALS = (CONV_PER_CYCLE + (1 << FIRST_LEVELS) - 1) >> FIRST_LEVELS;
  localparam int unsigned PARTIAL_W = PRODUCT_W + FIRST_LEVELS;
  localparam int unsigned TREE_W = PRODUCT_W + TREE_LEVELS;
  localparam int unsigned ROUND_W = DENSE_ACC_W + 1;
  localparam int LATENT_MAX = 2 ** (LATENT_W - 1) - 1;
  localparam int LATENT_MIN = -(2 ** (LATENT_W - 1));
  localparam bae_seq_t RESET_VIEW = '0;

  // Groups, halves and rows. Row r is half r % HALVES of group r / HALVES.
  localparam int unsigned GROUPS = WORDS_PER_FRAME;
  localparam int unsigned HALVES = LATENTS / GROUPS;
  localparam int unsigned ROWS = GROUPS * HALVES;
  localparam int unsigned ROW_W = CONV_PER_CYCLE * WEIGHT_W;

  // Stages, in cycles after the frame's phase 0
  localparam int unsigned ACC_STAGE = DENSE_ACC_START - 1;
  localparam int unsigned LATENT_STAGE = LATENT_READY - GROUPS;
  localparam int unsigned LATE_STAGE = IN_USE_CYCLES - 1;
  localparam int unsigned SHIFT_STAGE = LATENT_STAGE - 1;

  // Positions read from the banks, then from the late weight copy
  localparam int unsigned ISSUE_POSITIONS = 2 * GROUPS - 1;
  localparam int unsigned BANK_POSITIONS = IN_USE_CYCLES - DENSE_ISSUE_START;
  localparam int unsigned LATE_POSITIONS = ISSUE_POSITIONS - BANK_POSITIONS;
  localparam int unsigned LINES = 2 * BANK_POSITIONS + LATE_POSITIONS;
  localparam int unsigned LATE_SLICES = LATE_POSITIONS * (LATE_POSITIONS + 1) / 2;
  localparam int unsigned LATE_ROWS = LATE_SLICES * HALVES;

  // Rows per clock gate and per select group, latents per gate and per rotation select
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned GATE_FLOPS = 256;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned SELECT_LOADS = 100;
  localparam int unsigned SELECT_ROWS = group_size(ROWS, ROW_W, SELECT_LOADS);
  localparam int unsigned LATE_GROUP_ROWS = group_size(LATE_ROWS, ROW_W, SELECT_LOADS);
  localparam int unsigned ROTATION_ROWS = group_size(LATENTS, TREE_W, SELECT_LOADS);
  localparam int unsigned SELECT_GROUPS = (ROWS + SELECT_ROWS - 1) / SELECT_ROWS;
  localparam int unsigned LATE_GROUPS = (LATE_ROWS + LATE_GROUP_ROWS - 1) / LATE_GROUP_ROWS;
  localparam int unsigned ROTATIONS = (LATENTS + ROTATION_ROWS - 1) / ROTATION_ROWS;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef partial_t [PARTIALS-1:0] partials_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [LINES-1:0] lines_t;
  typedef bae_weight_t [CONV_PER_CYCLE-1:0] weights_t;

  // First levels of the balanced tree, neighbours added pairwise
  function automatic partials_t first_levels(input bae_product_t [CONV_PER_CYCLE-1:0] products);
    partial_t [CONV_PER_CYCLE-1:0] node;
    int unsigned count;
    for (int unsigned i = 0; i < CONV_PER_CYCLE; i++) begin
      node[i] = partial_t'(products[i]);
    end
    count = CONV_PER_CYCLE;
    for (int unsigned level = 0; level < FIRST_LEVELS; level++) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
      count = (count + 1) >> 1;
    end
    return node[PARTIALS-1:0];
  endfunction

  function automatic tree_t tree_sum(input partials_t partials);
    tree_t [PARTIALS-1:0] node;
    for (int unsigned i = 0; i < PARTIALS; i++) begin
      node[i] = tree_t'(partials[i]);
    end
    for (int unsigned count = PARTIALS; count > 1; count = (count + 1) >> 1) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
      if (count[0]) begin
        node[count>>1] = node[count-1];
      end
    end
    return node[0];
  endfunction

  // As in the conv layer, shifting by s - 1, adding one and shifting once
  // more gives floor((acc + 2^(s-1)) / 2^s) with a single spare bit.
  function automatic bae_latent_t requantize(input bae_dense_acc_t sum, input bae_shift_t shift);
    round_t rounded;
    if (shift == '0) begin
      rounded = round_t'(sum);
    end else begin
      rounded = ((round_t'(sum) >>> (shift - 1'b1)) + round_t'(1)) >>> 1;
    end
    if (rounded > round_t'(LATENT_MAX)) return bae_latent_t'(LATENT_MAX);
    if (rounded < round_t'(LATENT_MIN)) return bae_latent_t'(LATENT_MIN);
    return rounded[LATENT_W-1:0];
  endfunction

  // Select line of position q and bank b, or of late position q. The decode functions below
  // read only the phase and a few records of the view.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned line_index(input int unsigned q, input int unsigned b);
    return (q < BANK_POSITIONS) ? 2 * q + b : 2 * BANK_POSITIONS + q - BANK_POSITIONS;
  endfunction

  // The one or two frames at a position in the view's phase, each on the line of its bank
  function automatic lines_t position_lines(input bae_seq_t view);
    int unsigned age;
    bae_record_t record;
    position_lines = '0;
    for (int unsigned q = 0; q < ISSUE_POSITIONS; q++) begin
      age = DENSE_ISSUE_START + q;
      record = view.records[age/WORDS_PER_FRAME];
      if (int'(view.phase) == int'(age % WORDS_PER_FRAME) && record.valid) begin
        position_lines[line_index(q, int'(record.bank))] = 1'b1;
      end
    end
  endfunction

  // Lines a select group needs: the positions of its first to its last group
  function automatic int unsigned first_group(input int unsigned first_row, input int unsigned count);
    int unsigned lowest;
    lowest = GROUPS - 1;
    for (int unsigned r = first_row; r < first_row + count; r++) begin
      if (r / HALVES < lowest) lowest = r / HALVES;
    end
    return lowest;
  endfunction

  function automatic int unsigned last_group(input int unsigned first_row, input int unsigned count);
    int unsigned highest;
    highest = 0;
    for (int unsigned r = first_row; r < first_row + count; r++) begin
      if (r / HALVES > highest) highest = r / HALVES;
    end
    return highest;
  endfunction

  // Late weight slice of group g at late position q
  function automatic int unsigned late_slice(input int unsigned g, input int unsigned q);
    int unsigned slice;
    slice = 0;
    for (int unsigned p = BANK_POSITIONS; p < ISSUE_POSITIONS; p++) begin
      for (int unsigned h = p - (GROUPS - 1); h < GROUPS; h++) begin
        if (p == q && h == g) return slice;
        slice++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned late_group_of(input int unsigned slice);
    int unsigned index;
    index = 0;
    for (int unsigned p = BANK_POSITIONS; p < ISSUE_POSITIONS; p++) begin
      for (int unsigned h = p - (GROUPS - 1); h < GROUPS; h++) begin
        if (index == slice) return h;
        index++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned late_position_of(input int unsigned slice);
    int unsigned index;
    index = 0;
    for (int unsigned p = BANK_POSITIONS; p < ISSUE_POSITIONS; p++) begin
      for (int unsigned h = p - (GROUPS - 1); h < GROUPS; h++) begin
        if (index == slice) return p;
        index++;
      end
    end
    return 0;
  endfunction

  // Bank lines of a frame at one age, none if it is not valid
  function automatic logic [1:0] bank_lines(input bae_seq_t view, input int unsigned age);
    bae_record_t record;
    record = view.records[age/WORDS_PER_FRAME];
    bank_lines = '0;
    if (int'(view.phase) == int'(age % WORDS_PER_FRAME) && record.valid) begin
      bank_lines[record.bank] = 1'b1;
    end
  endfunction

  // Rotation: line i is set when accumulator k takes group (i - k) mod 8, so line k is its restart
  function automatic logic [GROUPS-1:0] rotation(input bae_seq_t view);
    rotation = '0;
    rotation[(int'(view.phase)+GROUPS-ACC_STAGE%GROUPS)%GROUPS] = 1'b1;
  endfunction

  function automatic logic latent_load(input bae_seq_t view, input int unsigned step);
    return stage_record(view, LATENT_STAGE + step).valid &&
        stage_step(view, LATENT_STAGE + step) == '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam lines_t RESET_LINES = position_lines(RESET_VIEW);

  // Current view, rebuilt for the assertions
`ifdef BAE_ASSERTIONS_ON
  bae_seq_t view_q;
  lines_t   view_lines;

  assign view_lines = position_lines(view_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= RESET_VIEW;
    end else begin
      view_q <= seq_next_i;
    end
  end
`endif

  // Weight select, one group per set of rows
  lines_t                     lines_d;
  lines_t [SELECT_GROUPS-1:0] select_lines;
  logic   [SELECT_GROUPS-1:0] select_mismatch;

  assign lines_d = position_lines(seq_next_i);

  for (genvar n = 0; n < SELECT_GROUPS; n++) begin : g_select
    localparam int unsigned FIRST = n * SELECT_ROWS;
    localparam int unsigned COUNT = group_count(n, SELECT_ROWS, ROWS);
    localparam int unsigned LOW = line_index(first_group(FIRST, COUNT), 0);
    localparam int unsigned HIGH = line_index(last_group(FIRST, COUNT) + GROUPS - 1, 1);

    logic [HIGH-LOW:0] lines_q;

    bae_tmr_reg #(
        .WIDTH      (HIGH - LOW + 1),
        .RESET_VALUE(RESET_LINES[HIGH:LOW])
    ) u_issue_select (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (lines_d[HIGH:LOW]),
        .q_o       (lines_q),
        .mismatch_o(select_mismatch[n])
    );

    always_comb begin
      select_lines[n] = '0;
      select_lines[n][HIGH:LOW] = lines_q;
    end

    `BAE_ASSERT(a_select_follows_view, lines_q == view_lines[HIGH:LOW], clk_i, rst_ni)
  end

  // Late weights, copied in the last cycle of the bank-in-use window. Row lr is slice lr % SLICES
  // of half lr / SLICES.
  weights_t [LATE_ROWS-1:0] late_weight;
  logic     [LATE_GROUPS-1:0] late_mismatch;
  logic     [1:0] late_lines_d;

  assign late_lines_d = bank_lines(seq_next_i, LATE_STAGE);

  for (genvar n = 0; n < LATE_GROUPS; n++) begin : g_late
    localparam int unsigned FIRST = n * LATE_GROUP_ROWS;
    localparam int unsigned COUNT = group_count(n, LATE_GROUP_ROWS, LATE_ROWS);

    logic     [      1:0] bank_q;
    weights_t [COUNT-1:0] copy_d;

    for (genvar i = 0; i < COUNT; i++) begin : g_late_row
      localparam int unsigned SLICE = (FIRST + i) % LATE_SLICES;
      localparam int unsigned HALF = (FIRST + i) / LATE_SLICES;
      localparam int unsigned GROUP = late_group_of(SLICE);
      localparam int unsigned LATENT = HALF * GROUPS + late_position_of(SLICE) - GROUP;

      assign copy_d[i] = (weight_i[0][LATENT][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE] &
                          {ROW_W{bank_q[0]}}) |
          (weight_i[1][LATENT][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE] & {ROW_W{bank_q[1]}});
    end

    bae_gated_group #(
        .WIDTH       (COUNT * ROW_W),
        .ENABLE_W    (2),
        .ENABLE_RESET(bank_lines(RESET_VIEW, LATE_STAGE))
    ) u_late (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (late_lines_d),
        .condition_i(1'b1),
        .d_i        (copy_d),
        .q_o        (late_weight[FIRST+:COUNT]),
        .enable_o   (bank_q),
        // verilator lint_off PINCONNECTEMPTY
        .live_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .mismatch_o (late_mismatch[n])
    );

    `BAE_ASSERT(a_late_follows_view, bank_q == bank_lines(view_q, LATE_STAGE), clk_i, rst_ni)
  end

  // Multipliers. Each holds its group's activation for the frame and takes the weight of its
  // position, zero for a zero activation or a position without a valid frame.
  bae_product_t [ROWS-1:0][CONV_PER_CYCLE-1:0] product;
  logic         [ROWS-1:0]                     row_active;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned GROUP = r / HALVES;
    localparam int unsigned HALF = r % HALVES;

    lines_t   lines;
    logic     row_valid;
    weights_t selected;

    assign lines = select_lines[r/SELECT_ROWS];

    always_comb begin
      row_valid = 1'b0;
      selected  = '0;
      for (int unsigned k = 0; k < GROUPS; k++) begin
        if (GROUP + k < BANK_POSITIONS) begin
          for (int unsigned b = 0; b < 2; b++) begin
            row_valid |= lines[line_index(GROUP+k, b)];
            selected |= weight_i[b][HALF*GROUPS+k][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE] &
                {ROW_W{lines[line_index(GROUP+k, b)]}};
          end
        end else begin
          row_valid |= lines[line_index(GROUP+k, 0)];
          selected |= late_weight[HALF*LATE_SLICES+late_slice(GROUP, GROUP + k)] &
              {ROW_W{lines[line_index(GROUP+k, 0)]}};
        end
      end
    end

    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_multiplier
      bae_weight_t weight;

      assign weight = nonzero_i[GROUP][j] ? selected[j] : '0;
      assign product[r][j] = $signed({1'b0, activation_i[GROUP][j]}) * weight;

`ifdef BAE_ASSERTIONS_ON
      logic               view_valid;
      logic               view_bank;
      logic [PHASE_W-1:0] view_step;

      assign view_valid = stage_record(view_q, DENSE_ISSUE_START + GROUP).valid;
      assign view_bank  = stage_record(view_q, DENSE_ISSUE_START + GROUP).bank;
      assign view_step  = stage_step(view_q, DENSE_ISSUE_START + GROUP);
`endif

      `BAE_ASSERT(a_activation_held, view_step != '0 |-> $stable(activation_i[GROUP][j]), clk_i,
                  rst_ni)
      `BAE_ASSERT(a_operands_idle, (!view_valid || !nonzero_i[GROUP][j]) |-> weight == '0, clk_i,
                  rst_ni)
      `BAE_ASSERT(a_operands_follow_view,
                  (view_valid && nonzero_i[GROUP][j] && GROUP + int'(view_step) < BANK_POSITIONS)
                      |-> weight == weight_i[view_bank][HALF*GROUPS+int'(view_step)][
                      GROUP*CONV_PER_CYCLE+j], clk_i, rst_ni)
    end

    assign row_active[r] = row_valid && (|nonzero_i[GROUP]);
  end

  // Products and first adder levels. Every stage from here on has one clock gate and one live
  // flag per group of rows or per latent step, because the frame boundary moves through the groups
  // and a shared gate or flag would hold two frames at once. The two rows of a group share their
  // activations, so they are live together.
  partials_t [GROUPS-1:0][HALVES-1:0] partial_d;
  partials_t [GROUPS-1:0][HALVES-1:0] partial_q;
  logic      [GROUPS-1:0]             issue_live;

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      partial_d[r/HALVES][r%HALVES] = first_levels(product[r]);
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_issue_gate
    bae_gated_group #(
        .WIDTH    ($bits(partial_q[g])),
        .ENABLE_W (0),
        .LIVE_FLAG(1'b1)
    ) u_issue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(row_active[g*HALVES]),
        .d_i        (partial_d[g]),
        .q_o        (partial_q[g]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .mismatch_o (),
        // verilator lint_on PINCONNECTEMPTY
        .live_o     (issue_live[g])
    );
  end

  // Rest of the tree
  tree_t [GROUPS-1:0][HALVES-1:0] sum_d;
  tree_t [GROUPS-1:0][HALVES-1:0] sum_q;
  logic  [GROUPS-1:0]             row_live;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        sum_d[g][h] = tree_sum(partial_q[g][h]);
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_tree_gate
    bae_gated_group #(
        .WIDTH    ($bits(sum_q[g])),
        .ENABLE_W (0),
        .LIVE_FLAG(1'b1)
    ) u_tree (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(issue_live[g]),
        .d_i        (sum_d[g]),
        .q_o        (sum_q[g]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .mismatch_o (),
        // verilator lint_on PINCONNECTEMPTY
        .live_o     (row_live[g])
    );
  end

  // Rotating select of the row sums
  logic  [ROTATIONS-1:0][GROUPS-1:0] rotation_q;
  logic  [ROTATIONS-1:0]             rotation_mismatch;
  tree_t [   GROUPS-1:0][HALVES-1:0] taken;
  logic  [   GROUPS-1:0]             taken_live;
  logic  [   GROUPS-1:0]             restart;

  for (genvar n = 0; n < ROTATIONS; n++) begin : g_acc_select
    bae_tmr_reg #(
        .WIDTH      (GROUPS),
        .RESET_VALUE(rotation(RESET_VIEW))
    ) u_acc_select (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (rotation(seq_next_i)),
        .q_o       (rotation_q[n]),
        .mismatch_o(rotation_mismatch[n])
    );

    `BAE_ASSERT(a_rotation_follows_view, rotation_q[n] == rotation(view_q), clk_i, rst_ni)
  end

  // Latent step k of a half takes the row sum of group g on line (g + k) mod 8. Its live flag
  // comes with it, and both halves of a step read the same flag.
  always_comb begin
    for (int unsigned k = 0; k < GROUPS; k++) begin
      taken_live[k] = 1'b0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        taken[k][h] = '0;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          taken[k][h] |= sum_q[g][h] & {TREE_W{rotation_q[(h*GROUPS+k)/ROTATION_ROWS][(g+k)%GROUPS]}};
        end
      end
      for (int unsigned g = 0; g < GROUPS; g++) begin
        taken_live[k] |= row_live[g] & rotation_q[k/ROTATION_ROWS][(g+k)%GROUPS];
      end
      restart[k] = rotation_q[k/ROTATION_ROWS][k];
    end
  end

  // Accumulators, one gate per latent step. A restart always loads, because the accumulator still
  // holds the last frame.
  bae_dense_acc_t [GROUPS-1:0][HALVES-1:0] acc_d;
  bae_dense_acc_t [GROUPS-1:0][HALVES-1:0] acc_q;

  always_comb begin
    for (int unsigned k = 0; k < GROUPS; k++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        acc_d[k][h] = (restart[k] ? '0 : acc_q[k][h]) +
            (taken_live[k] ? bae_dense_acc_t'(taken[k][h]) : '0);
      end
    end
  end

  for (genvar k = 0; k < GROUPS; k++) begin : g_acc_gate
    bae_gated_group #(
        .WIDTH   ($bits(acc_q[k])),
        .ENABLE_W(0)
    ) u_acc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(restart[k] || taken_live[k]),
        .d_i        (acc_d[k]),
        .q_o        (acc_q[k]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .live_o     (),
        .mismatch_o ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // Dense shift, copied before the bank-in-use window ends and held for the eight latent steps
  logic       [1:0] shift_bank_q;
  logic             shift_mismatch;
  bae_shift_t       shift_d;
  bae_shift_t       shift_q;

  always_comb begin
    shift_d = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      shift_d |= shift_i[b] & {SHIFT_W{shift_bank_q[b]}};
    end
  end

  bae_gated_group #(
      .WIDTH       (SHIFT_W),
      .ENABLE_W    (2),
      .ENABLE_RESET(bank_lines(RESET_VIEW, SHIFT_STAGE))
  ) u_latent_shift (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_d_i (bank_lines(seq_next_i, SHIFT_STAGE)),
      .condition_i(1'b1),
      .d_i        (shift_d),
      .q_o        (shift_q),
      .enable_o   (shift_bank_q),
      // verilator lint_off PINCONNECTEMPTY
      .live_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .mismatch_o (shift_mismatch)
  );

  // Latents, each step loaded one cycle after its accumulator is complete
  logic [GROUPS-1:0] latent_mismatch;

  for (genvar k = 0; k < GROUPS; k++) begin : g_latent
    // verilator lint_off UNUSEDSIGNAL
    logic load_q;
    // verilator lint_on UNUSEDSIGNAL
    bae_latent_t [HALVES-1:0] latent_d;
    bae_latent_t [HALVES-1:0] latent_q;

    always_comb begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        latent_d[h] = requantize(acc_q[k][h], shift_q);
      end
    end

    bae_gated_group #(
        .WIDTH       ($bits(latent_q)),
        .ENABLE_RESET(latent_load(RESET_VIEW, k))
    ) u_latent (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (latent_load(seq_next_i, k)),
        .condition_i(1'b1),
        .d_i        (latent_d),
        .q_o        (latent_q),
        .enable_o   (load_q),
        // verilator lint_off PINCONNECTEMPTY
        .live_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .mismatch_o (latent_mismatch[k])
    );

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      assign latent_o[h*GROUPS+k] = latent_q[h];
    end

    `BAE_ASSERT(a_latent_follows_view, load_q == latent_load(view_q, k), clk_i, rst_ni)
  end

  assign upset_o = (|select_mismatch) || (|late_mismatch) || (|rotation_mismatch) ||
      shift_mismatch || (|latent_mismatch);

  // Assertions
  `BAE_ASSERT_INIT(a_halves_fill_latents, HALVES * GROUPS == LATENTS)
  `BAE_ASSERT_INIT(a_partials_fit, PARTIAL_W <= TREE_W)
  `BAE_ASSERT_INIT(a_sum_fits, DENSE_ACC_W >= PRODUCT_W + $clog2(CONV_OUTPUTS))
  `BAE_ASSERT_INIT(a_latents_after_last_group,
                   LATENT_READY == DENSE_ACC_START + 2 * WORDS_PER_FRAME - 1)
  `BAE_ASSERT_INIT(a_late_positions_inside, BANK_POSITIONS >= GROUPS && BANK_POSITIONS < ISSUE_POSITIONS)
  `BAE_ASSERT_INIT(a_copies_inside_window, SHIFT_STAGE < IN_USE_CYCLES && LATE_STAGE < IN_USE_CYCLES)
  `BAE_ASSERT_INIT(a_last_record_kept, (DENSE_ISSUE_START + ISSUE_POSITIONS) / WORDS_PER_FRAME < RECORDS)
  `BAE_ASSERT_INIT(a_issue_gates_small, HALVES * PARTIALS * PARTIAL_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_tree_gates_small, HALVES * TREE_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_acc_gates_small, HALVES * DENSE_ACC_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_late_groups_small, LATE_GROUP_ROWS * ROW_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_reset_view_idle, position_lines(RESET_VIEW) == '0)

  for (genvar g = 0; g < GROUPS; g++) begin : g_flag
    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_activation
      `BAE_ASSERT(a_nonzero_flag, nonzero_i[g][j] == |activation_i[g][j], clk_i, rst_ni)
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_skip
    `BAE_ASSERT(a_skipped_row_zero, !row_active[r] |-> partial_d[r/HALVES][r%HALVES] == '0, clk_i,
                rst_ni)
    `BAE_ASSERT(a_rows_live_together, row_active[r] == row_active[r/HALVES*HALVES], clk_i, rst_ni)
  end

  `BAE_ASSERT(a_shift_follows_view, shift_bank_q == bank_lines(view_q, SHIFT_STAGE), clk_i, rst_ni)

endmodule
