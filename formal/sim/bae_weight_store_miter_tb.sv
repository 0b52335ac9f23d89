// Random test of the weight-store miter, one copy of every segment upset
module bae_weight_store_miter_tb;
  import bae_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned COPY_CYCLES = 1000;

  // A gated copy stays wrong until the segment is next clocked, so flips stop
  // for longer than one scrub round before the upset copy changes
  localparam int unsigned QUIET_CYCLES = 2 * SEGMENTS;

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  bae_item_write_t item_write;
  logic            item_read_bank;
  bae_item_addr_t  item_read_addr;
  int unsigned     upset_copy;
  logic            upset_enable;
  logic            upset;
  int unsigned     writes;
  int unsigned     flips;
  int unsigned     upsets_seen;

  bae_weight_store_miter u_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .item_write_i    (item_write),
      .item_read_bank_i(item_read_bank),
      .item_read_addr_i(item_read_addr),
      .upset_i         (upset),
      .upset_copy_i    (2'(upset_copy))
  );

  always #5 clk = !clk;

  // Random segment contents, only in the bits that exist
  function automatic logic [ITEMS_PER_SEGMENT-1:0][ITEM_W-1:0] random_segment(
      input int unsigned segment);
    for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
      random_segment[i] =
          item_mask(bae_item_addr_t'(segment * ITEMS_PER_SEGMENT + i), 8'($urandom));
    end
  endfunction

  // Copy k of every segment, and of the scrub pointer, in the upset store. The
  // flips are drawn after a rising edge and made at the falling edge, and
  // upset tells the miter about them.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      always @(negedge clk) begin
        if (upset) begin
          case (upset_copy)
            0:
            u_check.u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[0].u_copy.item_q = random_segment(
                s);
            1:
            u_check.u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[1].u_copy.item_q = random_segment(
                s);
            default:
            u_check.u_faulty.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[2].u_copy.item_q = random_segment(
                s);
          endcase
        end
      end
    end
  end

  always @(negedge clk) begin
    if (upset) begin
      case (upset_copy)
        0: u_check.u_faulty.u_banks.u_scrub_pointer.g_copy[0].u_copy.q_q = SEGMENT_W'($urandom);
        1: u_check.u_faulty.u_banks.u_scrub_pointer.g_copy[1].u_copy.q_q = SEGMENT_W'($urandom);
        default:
        u_check.u_faulty.u_banks.u_scrub_pointer.g_copy[2].u_copy.q_q = SEGMENT_W'($urandom);
      endcase
    end
  end

  always @(posedge clk) begin
    if (u_check.faulty_upset) begin
      upsets_seen++;
    end
  end

  initial begin
    // A real reset edge clears the random power-up state before the first clock
    #1;
    rst_n = 1'b0;

    upset_copy = 0;
    upset_enable = 1'b0;
    upset = 1'b0;
    writes = 0;
    flips = 0;
    upsets_seen = 0;
    item_write = '0;
    item_read_bank = 1'b0;
    item_read_addr = '0;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      upset_copy = (cycle / COPY_CYCLES) % 3;
      upset_enable = (cycle % COPY_CYCLES) < COPY_CYCLES - QUIET_CYCLES;
      rst_n = ($urandom_range(999) != 0);
      upset = upset_enable && rst_n && ($urandom_range(3) == 0);
      item_write.valid = ($urandom_range(3) == 0);
      item_write.bank = 1'($urandom);
      item_write.item = ITEM_ADDR_W'($urandom_range(ITEMS + 7));
      item_write.data = ITEM_W'($urandom);
      item_read_bank = 1'($urandom);
      item_read_addr = ITEM_ADDR_W'($urandom_range(ITEMS + 7));
      if (item_write.valid) begin
        writes++;
      end
      if (upset) begin
        flips++;
      end
    end

    $display("bae_weight_store_miter_tb: %0d cycles, %0d writes, %0d flip cycles, %0d upset cycles",
             CYCLES, writes, flips, upsets_seen);
    if (writes < CYCLES / 8 || flips < CYCLES / 8 || upsets_seen < flips) begin
      $error("too few writes or upsets to exercise the miter");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
