// Random test of the segment miter on every segment kind of the tree store,
// one copy of each upset
module bae_weight_segment_miter_tb;

`ifdef BAE_SMALL
  localparam int unsigned KINDS = 12;
`else
  localparam int unsigned KINDS = 24;
`endif
  localparam int unsigned ITEM_W = 8;
  localparam int unsigned ITEM_COUNT = bae_classifier_pkg::ITEMS_PER_SCRUB_SEGMENT;
  localparam int unsigned SCRUB_PERIOD = bae_classifier_pkg::SCRUB_SEGMENTS;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned COPY_CYCLES = 1000;

  // A gated copy stays wrong until its segment is next clocked, so flips stop
  // for two scrub rounds before the upset copy changes
  localparam int unsigned QUIET_CYCLES = 2 * SCRUB_PERIOD;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b1;
  logic        [ITEM_COUNT-1:0]        write;
  logic        [    ITEM_W-1:0]        write_data;
  logic        [     KINDS-1:0]        scrub;
  logic        [     KINDS-1:0]        upset;
  int unsigned                         upset_copy;
  logic                                upset_enable;
  int unsigned                         writes;
  int unsigned                         flips;
  int unsigned                         upsets_seen;

  always #5 clk = !clk;

  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    bae_weight_segment_miter #(
        .MASK (k),
        .MASKS(KINDS)
    ) u_check (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .write_i     (write),
        .write_data_i(write_data),
        .scrub_i     (scrub[k]),
        .upset_copy_i(2'(upset_copy)),
        .upset_i     (upset[k])
    );

    // Flips are drawn after a rising edge and made at the falling edge, and
    // only in the bits that the items store
    always @(negedge clk) begin
      if (upset[k]) begin
        logic [ITEM_COUNT-1:0][ITEM_W-1:0] value;
        value = {ITEM_COUNT{8'($urandom)}} ^ (ITEM_COUNT * ITEM_W)'({$urandom, $urandom, $urandom,
                                                                     $urandom, $urandom, $urandom});
        value &= u_check.ITEM_MASK;
        case (upset_copy)
          0: u_check.u_faulty.g_copy[0].u_copy.item_q = value;
          1: u_check.u_faulty.g_copy[1].u_copy.item_q = value;
          default: u_check.u_faulty.g_copy[2].u_copy.item_q = value;
        endcase
      end
    end

    always @(posedge clk) begin
      if (rst_n && u_check.faulty_upset) begin
        upsets_seen++;
      end
    end
  end

  initial begin
    // A real reset edge clears the random power-up state before the first clock
    #1;
    rst_n = 1'b0;

    upset_copy = 0;
    upset_enable = 1'b0;
    upset = '0;
    scrub = '0;
    writes = 0;
    flips = 0;
    upsets_seen = 0;
    write = '0;
    write_data = '0;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      upset_copy = (cycle / COPY_CYCLES) % 3;
      upset_enable = (cycle % COPY_CYCLES) < COPY_CYCLES - QUIET_CYCLES;
      rst_n = ($urandom_range(999) != 0);
      for (int k = 0; k < KINDS; k++) begin
        upset[k] = upset_enable && rst_n && ($urandom_range(7) == 0);
        scrub[k] = (cycle + k) % SCRUB_PERIOD == 0;
        if (upset[k]) flips++;
      end
      write = '0;
      if ($urandom_range(3) == 0) begin
        write[$urandom_range(ITEM_COUNT - 1)] = 1'b1;
        writes++;
      end
      write_data = ITEM_W'($urandom);
    end

    $display("bae_weight_segment_miter_tb: %0d kinds, %0d cycles, %0d writes, %0d flips, %0d upset cycles",
             KINDS, CYCLES, writes, flips, upsets_seen);
    if (writes < CYCLES / 8 || flips < CYCLES || upsets_seen < flips / 2) begin
      $error("too few writes or upsets to exercise the miter");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
