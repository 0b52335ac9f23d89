// Tree evaluator unit testbench: path compares against a direct tree walk
module bae_tree_evaluator_tb;
  import bae_classifier_pkg::*;

  localparam int unsigned FRAMES = 4000;
  localparam int unsigned WORDS = bae_pkg::WORDS_PER_FRAME;
  localparam int unsigned PATHS = 2 ** (DEPTH - 1);

  logic                          clk;
  logic                          rst_n;
  bae_stage_t                    stage;
  bae_feature_t   [FEATURES-1:0] feature;
  bae_tree_bank_t [   BANKS-1:0] bank;
  bae_leaf_t      [   TREES-1:0] leaf;

  int unsigned                   seed = 32'h7a3e_1105;
  int unsigned                   checks;
  int unsigned                   failures;
  int unsigned                   past_features;
  int unsigned                   reached              [TREES][PATHS];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bae_tree_evaluator u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .stage_i  (stage),
      .feature_i(feature),
      .bank_i   (bank),
      .leaf_o   (leaf)
  );

  function automatic int unsigned draw();
    seed = seed * 1103515245 + 12345;
    return seed >> 8;
  endfunction

  // Features near the thresholds, so that both branches are taken
  function automatic bae_feature_t draw_feature();
    case (draw() % 4)
      0: return bae_feature_t'(draw());
      1: return bae_feature_t'(int'(draw() % 9) - 4);
      2: return 8'sh7f;
      default: return 8'sh80;
    endcase
  endfunction

  task automatic draw_banks();
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < TREES; t++) begin
        for (int n = 0; n < NODES; n++) begin
          bank[b].tree[t].node[n].index = bae_feature_index_t'(draw());
          bank[b].tree[t].node[n].threshold = bae_node_threshold_t'(int'(draw() % 9) - 4);
        end
        for (int l = 0; l < LEAVES; l++) begin
          bank[b].tree[t].leaf[l] = bae_leaf_t'(draw());
        end
      end
      bank[b].bias = bae_score_t'(draw());
      bank[b].threshold = bae_score_t'(draw());
    end
  endtask

  // Leaf of tree t for the features, walked from the root
  function automatic bae_leaf_t walk(input bae_tree_t tree,
                                     input bae_feature_t [FEATURES-1:0] value,
                                     output int unsigned path, output bit past);
    int unsigned node = 0;
    int unsigned index = 0;
    past = 1'b0;
    for (int level = 0; level < DEPTH; level++) begin
      bae_feature_t selected;
      logic right;
      selected = int'(tree.node[node].index) < FEATURES ? value[tree.node[node].index] : '0;
      if (level > 0 && int'(tree.node[node].index) >= FEATURES) past = 1'b1;
      right = selected > tree.node[node].threshold;
      index = 2 * index + int'(right);
      node  = 2 * node + 1 + int'(right);
    end
    path = index / 2;
    return tree.leaf[index];
  endfunction

  // Features and banks of cycles without a strobe are noise that the
  // evaluator must not read
  task automatic idle_cycle();
    @(negedge clk);
    stage = '0;
    stage.level_bank = DEPTH'(draw());
    stage.score_bank = 1'(draw());
    for (int f = 0; f < FEATURES; f++) feature[f] = draw_feature();
  endtask

  task automatic frame(int unsigned gap);
    bae_feature_t [FEATURES-1:0] value;
    logic frame_bank;

    frame_bank = 1'(draw());
    for (int f = 0; f < FEATURES; f++) value[f] = draw_feature();

    for (int level = 0; level < DEPTH; level++) begin
      @(negedge clk);
      stage = '0;
      stage.level_load[level] = 1'b1;
      stage.level_bank = DEPTH'(draw());
      stage.level_bank[level] = frame_bank;
      stage.score_bank = 1'(draw());
      if (level == 0) begin
        feature = value;
      end else begin
        for (int f = 0; f < FEATURES; f++) feature[f] = draw_feature();
      end
      if (level == DEPTH - 1) begin
        #1;
        for (int t = 0; t < TREES; t++) begin
          int unsigned path;
          bit past;
          bae_leaf_t expected;
          expected = walk(bank[frame_bank].tree[t], value, path, past);
          reached[t][path]++;
          past_features += int'(past);
          checks++;
          if (leaf[t] !== expected) begin
            failures++;
            if (failures <= 10) begin
              $display("FAIL tree %0d bank %0d: leaf %0d, expected %0d", t, frame_bank, leaf[t],
                       expected);
            end
          end
        end
      end
    end
    repeat (gap) idle_cycle();
  endtask

  initial begin
    rst_n   = 1'b0;
    stage   = '0;
    feature = '0;
    draw_banks();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) idle_cycle();

    // Frames at full rate and with gaps, new trees now and then
    for (int n = 0; n < FRAMES; n++) begin
      if (n % 500 == 499) draw_banks();
      frame(draw() % 4 == 0 ? WORDS - DEPTH + int'(draw() % 5) : WORDS - DEPTH);
    end

    for (int t = 0; t < TREES; t++) begin
      for (int p = 0; p < PATHS; p++) begin
        if (reached[t][p] == 0) begin
          failures++;
          $display("FAIL tree %0d never took path %0d to level %0d", t, p, DEPTH - 1);
        end
      end
    end
    if (FEATURES < 2 ** INDEX_W && past_features == 0) begin
      failures++;
      $display("FAIL no level below the root selected an index past the last feature");
    end

    $display("%0d leaf checks, %0d with an index past the features below the root, %0d failures",
             checks, past_features, failures);
    if (failures == 0) $display("PASS");
    else $fatal(1, "tree evaluator unit test failed");
    $finish;
  end

endmodule
