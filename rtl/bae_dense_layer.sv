`include "bae_assert.svh"

// Dense layer of the MAC array. The conv layer hands over one register of P activations per group
// g, held for a frame slot, and in step k of its group each of the P multipliers of a half
// multiplies its activation with the weight of latent k. Position q = g + k counts the cycles from
// the frame's first dense step, so the eight groups cover every latent once per cycle. Each row (one
// group and half) sums its P products in a MAC row in the cycle its weights arrive and holds the
// sum for one more cycle. A rotating select routes the eight row sums of a half into the
// accumulators of its latents, each of which restarts with group 0 and is rounded into its latent
// register one cycle after group 7. Positions after the bank-in-use window read a copy of their
// weights taken in its last cycle, and the dense shift is copied earlier too, so no bank is read
// after that window. Every control is the AND of a voted phase line and a voted record line, both
// decoded from the sequencer's next view, and every pipeline register group of a frame sits behind
// a gate of its own.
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
    output logic [WORDS_PER_FRAME-1:0] phase_o,
    output logic upset_o
);

  // Row sum width
  localparam int unsigned TREE_W = PRODUCT_W + $clog2(CONV_PER_CYCLE);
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

  // Rows per late copy gate and per record group, latents per phase group
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned GATE_FLOPS = 256;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned SELECT_LOADS = 100;
  localparam int unsigned LATE_GROUP_ROWS = group_size(LATE_ROWS, ROW_W, SELECT_LOADS);
  localparam int unsigned ROTATION_ROWS = group_size(LATENTS, TREE_W, SELECT_LOADS);
  localparam int unsigned LATE_GROUPS = (LATE_ROWS + LATE_GROUP_ROWS - 1) / LATE_GROUP_ROWS;
  localparam int unsigned ROTATIONS = (LATENTS + ROTATION_ROWS - 1) / ROTATION_ROWS;
  localparam int unsigned RECORD_ROWS = group_size(ROWS, GROUPS, SELECT_LOADS);
  localparam int unsigned RECORD_GROUPS = (ROWS + RECORD_ROWS - 1) / RECORD_ROWS;

  // Records of the frames in the dense issue stage
  localparam int unsigned RECORD_FIRST = DENSE_ISSUE_START / WORDS_PER_FRAME;
  localparam int unsigned RECORD_COUNT =
      (DENSE_ISSUE_START + 2 * WORDS_PER_FRAME - 2) / WORDS_PER_FRAME - RECORD_FIRST + 1;

  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [LINES-1:0] lines_t;
  typedef bae_weight_t [CONV_PER_CYCLE-1:0] weights_t;
  typedef logic [WORDS_PER_FRAME-1:0] phase_lines_t;
  typedef logic [RECORD_COUNT-1:0][1:0] record_lines_t;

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

  // Current phase, one-hot
  function automatic phase_lines_t phase_lines(input bae_seq_t view);
    phase_lines = '0;
    phase_lines[view.phase] = 1'b1;
  endfunction

  // Bank lines of each record of the issue stage, none for a frame that is not valid
  function automatic record_lines_t record_lines(input bae_seq_t view);
    record_lines = '0;
    for (int unsigned r = 0; r < RECORD_COUNT; r++) begin
      if (view.records[RECORD_FIRST+r].valid) begin
        record_lines[r][view.records[RECORD_FIRST+r].bank] = 1'b1;
      end
    end
  endfunction

  // Bank lines of the frame at one age, from the voted phase and record lines
  function automatic logic [1:0] bank_at(input phase_lines_t phase, input record_lines_t records,
                                         input int unsigned age);
    return records[age/WORDS_PER_FRAME-RECORD_FIRST] & {2{phase[age%WORDS_PER_FRAME]}};
  endfunction

  // Lines of the positions of one group
  function automatic lines_t group_mask(input int unsigned group);
    group_mask = '0;
    for (int unsigned q = group; q < group + GROUPS; q++) begin
      group_mask[line_index(q, 0)] = 1'b1;
      if (q < BANK_POSITIONS) group_mask[line_index(q, 1)] = 1'b1;
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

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

  // Phase and record lines. Each stage control of the layer is the AND of a
  // voted phase line and a voted record line, so two small groups serve the
  // weight selects, the rotation, the copies and the latent loads. The phase
  // groups are split by the loads of the rotation, the record groups by rows.
  phase_lines_t  [    ROTATIONS-1:0] phase_q;
  logic          [    ROTATIONS-1:0] phase_mismatch;
  record_lines_t [RECORD_GROUPS-1:0] record_q;
  logic          [RECORD_GROUPS-1:0] record_mismatch;

  for (genvar n = 0; n < ROTATIONS; n++) begin : g_phase
    bae_tmr_reg #(
        .WIDTH      (GROUPS),
        .RESET_VALUE(phase_lines(RESET_VIEW))
    ) u_phase (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (phase_lines(seq_next_i)),
        .q_o       (phase_q[n]),
        .mismatch_o(phase_mismatch[n])
    );

    `BAE_ASSERT(a_phase_follows_view, phase_q[n] == phase_lines(view_q), clk_i, rst_ni)
  end

  for (genvar n = 0; n < RECORD_GROUPS; n++) begin : g_record
    // The records change once a frame slot, so each copy is clocked on change
    bae_tmr_reg #(
        .WIDTH          ($bits(record_lines_t)),
        .RESET_VALUE    (record_lines(RESET_VIEW)),
        .CLOCK_ON_CHANGE(1'b1)
    ) u_record (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (record_lines(seq_next_i)),
        .q_o       (record_q[n]),
        .mismatch_o(record_mismatch[n])
    );

    `BAE_ASSERT(a_record_follows_view, record_q[n] == record_lines(view_q), clk_i, rst_ni)
  end

  assign phase_o = phase_q[0];

  // Late weights, copied in the last cycle of the bank-in-use window. Row lr is slice lr % SLICES
  // of half lr / SLICES.
  weights_t [LATE_ROWS-1:0] late_weight;

  for (genvar n = 0; n < LATE_GROUPS; n++) begin : g_late
    localparam int unsigned FIRST = n * LATE_GROUP_ROWS;
    localparam int unsigned COUNT = group_count(n, LATE_GROUP_ROWS, LATE_ROWS);

    logic     [      1:0] bank;
    logic     [      1:0] record_bank;
    logic                 changed;
    weights_t [COUNT-1:0] copy_d;

    assign bank = bank_at(phase_q[n%ROTATIONS], record_q[n%RECORD_GROUPS], LATE_STAGE);
    assign record_bank = record_q[n%RECORD_GROUPS][LATE_STAGE/WORDS_PER_FRAME-RECORD_FIRST];

    // Weights the copy must hold after a load, from the view and the bank inputs alone, because
    // the record lines change on a gated clock in the same edge as the copy. They are registered
    // here, since $past of a signal this wide reads wrong values in Verilator.
`ifdef BAE_ASSERTIONS_ON
    bae_record_t             view_record;
    logic                    view_load;
    logic                    view_loaded_q;
    weights_t    [COUNT-1:0] view_copy;
    weights_t    [COUNT-1:0] view_copy_q;

    assign view_record = stage_record(view_q, LATE_STAGE);
    assign view_load   = view_record.valid && stage_step(view_q, LATE_STAGE) == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        view_loaded_q <= 1'b0;
        view_copy_q   <= '0;
      end else begin
        view_loaded_q <= view_load;
        view_copy_q   <= view_copy;
      end
    end
`endif

    // The copy would reload the same weights in every frame, so its gate opens only when they
    // differ. Its data take the record lines alone and hold still between loads, and the load
    // itself still needs the phase line. A copy flop that was upset differs from its bank and is
    // reloaded at the next load, as before.
    for (genvar i = 0; i < COUNT; i++) begin : g_late_row
      localparam int unsigned SLICE = (FIRST + i) % LATE_SLICES;
      localparam int unsigned HALF = (FIRST + i) / LATE_SLICES;
      localparam int unsigned GROUP = late_group_of(SLICE);
      localparam int unsigned LATENT = HALF * GROUPS + late_position_of(SLICE) - GROUP;

      assign copy_d[i] = (weight_i[0][LATENT][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE] &
                          {ROW_W{record_bank[0]}}) |
          (weight_i[1][LATENT][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE] & {ROW_W{record_bank[1]}});

`ifdef BAE_ASSERTIONS_ON
      assign view_copy[i] =
          weight_i[view_record.bank][LATENT][GROUP*CONV_PER_CYCLE+:CONV_PER_CYCLE];
`endif
    end

    assign changed = copy_d != late_weight[FIRST+:COUNT];

    bae_gated_group #(
        .WIDTH   (COUNT * ROW_W),
        .ENABLE_W(0)
    ) u_late (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i((|bank) && changed),
        .d_i        (copy_d),
        .q_o        (late_weight[FIRST+:COUNT]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .live_o     (),
        .mismatch_o ()
        // verilator lint_on PINCONNECTEMPTY
    );

    `BAE_ASSERT(a_late_load_follows_view, (|bank) == view_load, clk_i, rst_ni)
    `BAE_ASSERT(a_late_copy_loaded, view_loaded_q |-> late_weight[FIRST+:COUNT] == view_copy_q,
                clk_i, rst_ni)
  end

  // Multipliers. Each holds its group's activation for the frame and takes the weight of its
  // position, zero for a zero activation or a position without a valid frame.
  weights_t [ROWS-1:0] row_weight;
  logic     [ROWS-1:0] row_active;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned GROUP = r / HALVES;
    localparam int unsigned HALF = r % HALVES;

    lines_t lines;
    logic   row_valid;

    // Lines of the row's eight positions
    always_comb begin
      lines = '0;
      for (int unsigned q = GROUP; q < GROUP + GROUPS; q++) begin
        if (q < BANK_POSITIONS) begin
          for (int unsigned b = 0; b < 2; b++) begin
            lines[line_index(q, b)] =
                bank_at(phase_q[r%ROTATIONS], record_q[r/RECORD_ROWS], DENSE_ISSUE_START + q) [b];
          end
        end else begin
          lines[line_index(q, 0)] =
              |bank_at(phase_q[r%ROTATIONS], record_q[r/RECORD_ROWS], DENSE_ISSUE_START + q);
        end
      end
    end

    `BAE_ASSERT(a_lines_follow_view, lines == (view_lines & group_mask(GROUP)), clk_i, rst_ni)

    assign row_valid = |lines;

    // The lines of each multiplier are cut while its activation is zero, so
    // its weight multiplexer stays still as well as its operands.
    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_multiplier
      lines_t      live_lines;
      bae_weight_t weight;

      assign row_weight[r][j] = weight;

      assign live_lines = lines & {LINES{nonzero_i[GROUP][j]}};

      always_comb begin
        weight = '0;
        for (int unsigned k = 0; k < GROUPS; k++) begin
          if (GROUP + k < BANK_POSITIONS) begin
            for (int unsigned b = 0; b < 2; b++) begin
              weight |= weight_i[b][HALF*GROUPS+k][GROUP*CONV_PER_CYCLE+j] &
                  {WEIGHT_W{live_lines[line_index(GROUP+k, b)]}};
            end
          end else begin
            weight |= late_weight[HALF*LATE_SLICES+late_slice(GROUP, GROUP+k)][j] &
                {WEIGHT_W{live_lines[line_index(GROUP+k, 0)]}};
          end
        end
      end

`ifdef BAE_ASSERTIONS_ON
      logic               view_valid;
      logic               view_bank;
      logic [PHASE_W-1:0] view_step;

      assign view_valid = stage_record(view_q, DENSE_ISSUE_START + GROUP).valid;
      assign view_bank  = stage_record(view_q, DENSE_ISSUE_START + GROUP).bank;
      assign view_step  = stage_step(view_q, DENSE_ISSUE_START + GROUP);
`endif

      // A re-phase moves the activation loads along with the phase, so only the
      // frames it keeps are checked
      `BAE_ASSERT(a_activation_held,
                  view_valid && view_step != '0 |-> $stable(activation_i[GROUP][j]), clk_i, rst_ni)
      `BAE_ASSERT(a_operands_idle, (!view_valid || !nonzero_i[GROUP][j]) |-> weight == '0, clk_i,
                  rst_ni)
      `BAE_ASSERT(a_operands_follow_view,
                  (view_valid && nonzero_i[GROUP][j] && GROUP + int'(view_step) < BANK_POSITIONS)
                      |-> weight == weight_i[view_bank][HALF*GROUPS+int'(view_step)][
                      GROUP*CONV_PER_CYCLE+j],
                  clk_i, rst_ni)
    end

    assign row_active[r] = row_valid && (|nonzero_i[GROUP]);
  end

  // Row sums. Every stage from here on has one clock gate and one live flag per group of rows or
  // per latent step, because the frame boundary moves through the groups and a shared gate or flag
  // would hold two frames at once. The two rows of a group share their activations, so they are
  // live together. The row sum is held for one more cycle, which keeps the accumulators on the
  // schedule.
  tree_t [GROUPS-1:0][HALVES-1:0] issue_d;
  tree_t [GROUPS-1:0][HALVES-1:0] issue_q;
  logic  [GROUPS-1:0]             issue_live;

  // The picked multiples pay for their subtraction and 3a adders only in long rows, so the small
  // build's rows of two products take the plain products.
  for (genvar r = 0; r < ROWS; r++) begin : g_row_sum
    bae_mac_row #(
        .LEAVES        (CONV_PER_CYCLE),
        .SUM_W         (TREE_W),
        .PICK_MULTIPLES(CONV_PER_CYCLE > 2)
    ) u_sum (
        .activation_i(activation_i[r/HALVES]),
        .weight_i    (row_weight[r]),
        .sum_o       (issue_d[r/HALVES][r%HALVES])
    );
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_issue_gate
    bae_gated_group #(
        .WIDTH    ($bits(issue_q[g])),
        .ENABLE_W (0),
        .LIVE_FLAG(1'b1)
    ) u_issue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(row_active[g*HALVES]),
        .d_i        (issue_d[g]),
        .q_o        (issue_q[g]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .mismatch_o (),
        // verilator lint_on PINCONNECTEMPTY
        .live_o     (issue_live[g])
    );
  end

  // Row sums a cycle later
  tree_t [GROUPS-1:0][HALVES-1:0] sum_q;
  logic  [GROUPS-1:0]             row_live;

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
        .d_i        (issue_q[g]),
        .q_o        (sum_q[g]),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .mismatch_o (),
        // verilator lint_on PINCONNECTEMPTY
        .live_o     (row_live[g])
    );
  end

  // Rotating select of the row sums: line i is set when latent step k takes
  // group (i - k) mod 8, so line k is the step's restart
  logic  [ROTATIONS-1:0][GROUPS-1:0] rotation_q;
  tree_t [   GROUPS-1:0][HALVES-1:0] taken;
  logic  [   GROUPS-1:0]             taken_live;
  logic  [   GROUPS-1:0]             restart;

  for (genvar n = 0; n < ROTATIONS; n++) begin : g_rotation
    for (genvar i = 0; i < GROUPS; i++) begin : g_line
      assign rotation_q[n][i] = phase_q[n][(i+ACC_STAGE)%GROUPS];
    end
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
  logic       [1:0] shift_bank;
  bae_shift_t       shift_d;
  bae_shift_t       shift_q;

  assign shift_bank = bank_at(phase_q[0], record_q[0], SHIFT_STAGE);

  always_comb begin
    shift_d = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      shift_d |= shift_i[b] & {SHIFT_W{shift_bank[b]}};
    end
  end

  bae_gated_group #(
      .WIDTH   (SHIFT_W),
      .ENABLE_W(0)
  ) u_latent_shift (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_d_i (1'b0),
      .condition_i(|shift_bank),
      .d_i        (shift_d),
      .q_o        (shift_q),
      // verilator lint_off PINCONNECTEMPTY
      .enable_o   (),
      .live_o     (),
      .mismatch_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Latents, each step loaded one cycle after its accumulator is complete, which is the cycle of
  // its restart. A frame that is not valid loads a latent it never sends.
  for (genvar k = 0; k < GROUPS; k++) begin : g_latent
    bae_latent_t [HALVES-1:0] latent_d;
    bae_latent_t [HALVES-1:0] latent_q;

    always_comb begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        latent_d[h] = requantize(acc_q[k][h], shift_q);
      end
    end

    bae_gated_group #(
        .WIDTH   ($bits(latent_q)),
        .ENABLE_W(0)
    ) u_latent (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_d_i (1'b0),
        .condition_i(restart[k]),
        .d_i        (latent_d),
        .q_o        (latent_q),
        // verilator lint_off PINCONNECTEMPTY
        .enable_o   (),
        .live_o     (),
        .mismatch_o ()
        // verilator lint_on PINCONNECTEMPTY
    );

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      assign latent_o[h*GROUPS+k] = latent_q[h];
    end
  end

  assign upset_o = (|phase_mismatch) || (|record_mismatch);

  // Assertions
  `BAE_ASSERT_INIT(a_halves_fill_latents, HALVES * GROUPS == LATENTS)
  `BAE_ASSERT_INIT(a_sum_fits, DENSE_ACC_W >= PRODUCT_W + $clog2(CONV_OUTPUTS))
  `BAE_ASSERT_INIT(a_latents_after_last_group,
                   LATENT_READY == DENSE_ACC_START + 2 * WORDS_PER_FRAME - 1)
  `BAE_ASSERT_INIT(a_late_positions_inside,
                   BANK_POSITIONS >= GROUPS && BANK_POSITIONS < ISSUE_POSITIONS)
  `BAE_ASSERT_INIT(a_copies_inside_window,
                   SHIFT_STAGE < IN_USE_CYCLES && LATE_STAGE < IN_USE_CYCLES)
  `BAE_ASSERT_INIT(a_last_record_kept,
                   (DENSE_ISSUE_START + ISSUE_POSITIONS) / WORDS_PER_FRAME < RECORDS)
  `BAE_ASSERT_INIT(a_issue_gates_small, HALVES * TREE_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_tree_gates_small, HALVES * TREE_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_acc_gates_small, HALVES * DENSE_ACC_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_late_groups_small, LATE_GROUP_ROWS * ROW_W <= GATE_FLOPS)
  `BAE_ASSERT_INIT(a_reset_view_idle, record_lines(RESET_VIEW) == '0)
  `BAE_ASSERT_INIT(
      a_records_cover_issue,
      RECORD_FIRST * WORDS_PER_FRAME <= DENSE_ISSUE_START && (RECORD_FIRST + RECORD_COUNT) * WORDS_PER_FRAME > LATE_STAGE)

  for (genvar g = 0; g < GROUPS; g++) begin : g_flag
    for (genvar j = 0; j < CONV_PER_CYCLE; j++) begin : g_activation
      `BAE_ASSERT(a_nonzero_flag, nonzero_i[g][j] == |activation_i[g][j], clk_i, rst_ni)
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_skip
    `BAE_ASSERT(a_skipped_row_zero, !row_active[r] |-> issue_d[r/HALVES][r%HALVES] == '0, clk_i,
                rst_ni)
    `BAE_ASSERT(a_rows_live_together, row_active[r] == row_active[r/HALVES*HALVES], clk_i, rst_ni)
  end

  `BAE_ASSERT_INIT(a_latents_at_restart, (LATENT_STAGE - ACC_STAGE) % GROUPS == 0)

endmodule
