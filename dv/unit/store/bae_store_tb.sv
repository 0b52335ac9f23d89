// Weight store unit testbench
module bae_store_tb;
  import bae_pkg::*;
  import bae_store_model_pkg::*;

  localparam string BENCH_NAME = "weight store";
  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;
  localparam int unsigned REPAIR_LIMIT = 34;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned REPORT_LIMIT = 20;

  // Item map as the specification gives it
  localparam int unsigned CONV_FIRST = CHANNELS;
  localparam int unsigned DENSE_FIRST = CONV_FIRST + 9 * FILTERS;
  localparam int unsigned SHIFT_FIRST = DENSE_FIRST + LATENTS * CONV_OUTPUTS;
  localparam int unsigned ITEM_COUNT = SHIFT_FIRST + 2;
`ifdef BAE_SMALL
  localparam int unsigned SPEC_ITEMS = 182;
`else
  localparam int unsigned SPEC_ITEMS = 1658;
`endif

  // Scrub segments and bench settings
  localparam int unsigned STORE_SEGMENTS = SEGMENTS;
  localparam int unsigned STORE_SEGMENT_ITEMS = ITEMS_PER_SEGMENT;
  localparam int unsigned STORE_ITEMS = ITEM_COUNT;
  localparam int unsigned SWEEP_SPAN = ITEM_COUNT + 3;
  localparam int unsigned RANDOM_WRITE_LAST = ITEM_COUNT - 1;
  localparam int unsigned STUCK_SEGMENT_0 = 3;
  localparam int unsigned STUCK_SEGMENT_1 = 17;
  localparam int unsigned STUCK_SEGMENT_2 = 29;
  localparam int unsigned POINTER_FIRST_BIT = 2;

  // A stale copy left by a stuck gate counts as flipped in the write's cycle
  localparam int unsigned STALE_COPY_START = 0;

  typedef bae_item_t item_t;
  typedef bae_item_addr_t item_addr_t;

  localparam item_t WRITE_DATA[7] = '{6'h15, 6'h2a, 6'h0c, 6'h31, 6'h0e, 6'h3c, 6'h2d};

  // Design
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  bae_item_write_t       item_write = '0;
  logic                  read_bank = 1'b0;
  bae_item_addr_t        read_item = '0;
  bae_item_t             read_data;
  bae_bank_t       [1:0] bank;
  logic                  upset;

  always #5 clk = !clk;

  if (1) begin : dut
    bae_weight_store u_weight_store (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .item_write_i    (item_write),
        .item_read_bank_i(read_bank),
        .item_read_addr_i(read_item),
        .item_read_data_o(read_data),
        .bank_o          (bank),
        .upset_o         (upset)
    );
  end

  bae_store_backdoor u_backdoor ();

  // Scoreboard and common tests
`define BAE_STORE_PATH dut.u_weight_store
`include "bae_store_bench.svh"

  function automatic bae_item_t stored_mask(input int unsigned item);
    if (item < CONV_FIRST) return 6'h07;
    if (item < SHIFT_FIRST) return 6'h3f;
    if (item < ITEM_COUNT) return 6'h1f;
    return 6'h00;
  endfunction

  function automatic bae_bank_t expected_bank(input int unsigned b);
    bae_bank_t contents;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      contents.calib[ch] = CALIB_W'(model.vote(b, ch));
    end
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned t = 0; t < 9; t++) begin
        contents.conv[f][t] = model.vote(b, CONV_FIRST + 9 * f + t);
      end
    end
    for (int unsigned j = 0; j < LATENTS; j++) begin
      for (int unsigned o = 0; o < CONV_OUTPUTS; o++) begin
        contents.dense[j][o] = model.vote(b, DENSE_FIRST + CONV_OUTPUTS * j + o);
      end
    end
    contents.conv_shift  = SHIFT_W'(model.vote(b, SHIFT_FIRST));
    contents.dense_shift = SHIFT_W'(model.vote(b, SHIFT_FIRST + 1));
    return contents;
  endfunction

  function automatic void check_bank(input int unsigned b);
    if (bank[b] !== expected_bank(b)) error($sformatf("bank %0d contents differ", b));
  endfunction

  function automatic bit size_matches();
    return ITEM_COUNT == SPEC_ITEMS && ITEMS == SPEC_ITEMS;
  endfunction

  task automatic test_narrow_masking();
    int unsigned item[8] = '{
        0,
        CHANNELS - 1,
        1,
        CONV_FIRST,
        SHIFT_FIRST - 1,
        SHIFT_FIRST,
        SHIFT_FIRST + 1,
        SHIFT_FIRST
    };
    bae_item_t data[8] = '{6'h3f, 6'h3f, 6'h38, 6'h3f, 6'h3f, 6'h3f, 6'h3f, 6'h20};
    bae_item_t expected[8] = '{6'h07, 6'h07, 6'h00, 6'h3f, 6'h3f, 6'h1f, 6'h1f, 6'h00};

    begin_test("narrow_masking");
    for (int k = 0; k < 8; k++) begin
      write(1, item[k], data[k]);
      read(1, item[k]);
      cycle();
      if (read_data !== expected[k]) begin
        error($sformatf("item %0d reads %h after writing %h", item[k], read_data, data[k]));
      end
      for (int unsigned c = 0; c < COPIES; c++) begin
        if (u_backdoor.peek(1, item[k], c) !== expected[k]) error("copy stores unmasked bits");
      end
    end
    if (bank[1].calib[0] !== 3'h7 || bank[1].dense_shift !== 5'h1f || bank[1].conv_shift !== 5'h00) begin
      error("narrow fields of the bank differ");
    end
    end_test();
  endtask

  task automatic test_backdoor_preload();
    int unsigned upsets_before;

    begin_test("backdoor_preload");
    upsets_before = upset_cycles;
    repeat (64) begin
      int unsigned b;
      int unsigned n;
      logic [7:0] value;

      b = $urandom_range(1);
      n = random_item();
      value = 8'($urandom);
      u_backdoor.preload(b, n, value);
      for (int unsigned c = 0; c < COPIES; c++) model.copies[b][n][c] = value[5:0] & stored_mask(n);
      read(b, n);
      cycle();
      if (read_data !== (value[5:0] & stored_mask(n))) begin
        error($sformatf("bank %0d item %0d reads %h after preloading %h", b, n, read_data, value));
      end
    end
    if (upset_cycles != upsets_before) error("preload counted as an upset");
    end_test();
  endtask

  task automatic run_store_tests();
    test_narrow_masking();
    test_backdoor_preload();
  endtask

endmodule
