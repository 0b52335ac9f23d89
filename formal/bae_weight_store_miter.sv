// Weight store with one copy of its segments and scrub pointer upset, against
// a fault-free store
module bae_weight_store_miter
  import bae_pkg::*;
#(
    parameter int unsigned UPSET_COPY = 0
) (
    input logic            clk_i,
    input logic            rst_ni,
    input bae_item_write_t item_write_i,
    input logic            item_read_bank_i,
    input bae_item_addr_t  item_read_addr_i
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;

  bae_item_t             reference_read_data;
  bae_item_t             faulty_read_data;
  bae_bank_t [BANKS-1:0] reference_bank;
  bae_bank_t [BANKS-1:0] faulty_bank;
  logic                  reference_upset;
  logic                  faulty_upset;

  bae_weight_store u_reference (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .item_write_i    (item_write_i),
      .item_read_bank_i(item_read_bank_i),
      .item_read_addr_i(item_read_addr_i),
      .item_read_data_o(reference_read_data),
      .bank_o          (reference_bank),
      .upset_o         (reference_upset)
  );

  bae_weight_store u_faulty (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .item_write_i    (item_write_i),
      .item_read_bank_i(item_read_bank_i),
      .item_read_addr_i(item_read_addr_i),
      .item_read_data_o(faulty_read_data),
      .bank_o          (faulty_bank),
      .upset_o         (faulty_upset)
  );

`ifdef FORMAL
  // The proof script cuts every copy of the other segments in both stores, so
  // only these segments are compared, in the bank and in the readback. They
  // hold calibration shifts, dense weights, and the layer shifts with unused
  // slots.
  localparam int unsigned CHECKED = 3;
  localparam int unsigned CHECKED_BANK[CHECKED] = '{0, 1, 1};
  localparam int unsigned CHECKED_SEGMENT[CHECKED] = '{0, 10, 30};

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Scrub pointer invariants for the induction
  for (genvar c = 0; c < COPIES; c++) begin : g_pointer
    always_comb begin
      a_reference_pointer :
      assert (u_reference.u_scrub_pointer.g_copy[c].u_copy.q_q
                                    == u_reference.u_scrub_pointer.g_copy[0].u_copy.q_q);
      if (c != UPSET_COPY) begin
        a_faulty_pointer :
        assert (u_faulty.u_scrub_pointer.g_copy[c].u_copy.q_q
                                   == u_reference.u_scrub_pointer.g_copy[0].u_copy.q_q);
      end
    end
  end

  for (genvar n = 0; n < CHECKED; n++) begin : g_checked
    localparam int unsigned BANK = CHECKED_BANK[n];
    localparam int unsigned SEGMENT = CHECKED_SEGMENT[n];
    localparam int unsigned FIRST_ITEM = SEGMENT * ITEMS_PER_SEGMENT;

    logic checked_read;

    assign checked_read = (item_read_bank_i == 1'(BANK))
                       && (item_read_addr_i >= ITEM_ADDR_W'(FIRST_ITEM))
                       && (item_read_addr_i < ITEM_ADDR_W'(FIRST_ITEM + ITEMS_PER_SEGMENT));

    always_comb begin
      a_segment_equal :
      assert (u_faulty.g_bank[BANK].g_segment[SEGMENT].segment_voted
                                == u_reference.g_bank[BANK].g_segment[SEGMENT].segment_voted);
      if (checked_read) begin
        a_readback_equal : assert (faulty_read_data == reference_read_data);
      end
    end

    // Induction invariants: the copies of the fault-free store agree and hold
    // no bit that an item does not have, and every copy of the upset store
    // but the upset one agrees with them
    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      always_comb begin
        a_reference_items :
        assert (u_reference.g_bank[BANK].g_segment[SEGMENT].g_copy[c].u_copy.item_q
                                    == u_reference.g_bank[BANK].g_segment[SEGMENT].g_copy[0].u_copy.item_q);
        if (c != UPSET_COPY) begin
          a_faulty_items :
          assert (u_faulty.g_bank[BANK].g_segment[SEGMENT].g_copy[c].u_copy.item_q
                                   == u_reference.g_bank[BANK].g_segment[SEGMENT].g_copy[0].u_copy.item_q);
        end
      end
    end

    for (genvar i = 0; i < ITEMS_PER_SEGMENT; i++) begin : g_item
      bae_item_t item;

      assign item = u_reference.g_bank[BANK].g_segment[SEGMENT].segment_voted[i];

      always_comb begin
        a_unstored_bits_clear :
        assert (item == item_mask(bae_item_addr_t'(FIRST_ITEM + i), 8'(item)));
      end
    end
  end
`else
  a_banks_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> faulty_bank == reference_bank);
  a_readback_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |-> faulty_read_data == reference_read_data);
`endif

endmodule
