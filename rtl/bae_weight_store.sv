// Two weight banks, each cut into 32 scrub segments of triplicated items. The
// scrubber visits segment i of both banks in cycle i mod 32, and a visited
// segment whose copies disagree is rewritten with the voted value, except for
// an item written in the same cycle, which takes the new value. Segments differ
// only in the bits their items store, so few distinct segments are built. The
// tree store uses the same bank module with its own item masks.
`include "bae_assert.svh"

module bae_weight_store
  import bae_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  bae_item_write_t       item_write_i,
    input  logic                  item_read_bank_i,
    input  bae_item_addr_t        item_read_addr_i,
    output bae_item_t             item_read_data_o,
    output bae_bank_t       [1:0] bank_o,
    output logic                  upset_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = SEGMENTS * ITEMS_PER_SEGMENT;

  bae_item_t [BANKS-1:0][SLOTS-1:0] voted;

  // Bits stored by the items of the segment starting at first_item
  function automatic bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_mask(input int unsigned first_item);
    for (int i = 0; i < ITEMS_PER_SEGMENT; i++) begin
      segment_mask[i] = item_mask(bae_item_addr_t'(first_item + i), 8'hFF);
    end
  endfunction

  // Bits stored by every slot of a bank
  function automatic bae_item_t [SLOTS-1:0] bank_mask();
    for (int s = 0; s < SEGMENTS; s++) begin
      bank_mask[s*ITEMS_PER_SEGMENT+:ITEMS_PER_SEGMENT] = segment_mask(s * ITEMS_PER_SEGMENT);
    end
  endfunction

  // Banks, scrubber and access
  bae_store_banks #(
      .ITEM_W       (ITEM_W),
      .BANKS        (BANKS),
      .SEGMENTS     (SEGMENTS),
      .SEGMENT_ITEMS(ITEMS_PER_SEGMENT),
      .ITEMS        (ITEMS),
      .ADDR_W       (ITEM_ADDR_W),
      .ITEM_MASK    (bank_mask())
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(item_write_i.valid),
      .write_bank_i (item_write_i.bank),
      .write_item_i (item_write_i.item),
      .write_data_i (item_write_i.data),
      .read_bank_i  (item_read_bank_i),
      .read_item_i  (item_read_addr_i),
      .read_data_o  (item_read_data_o),
      .voted_o      (voted),
      .upset_o      (upset_o)
  );

  // Bank contents in datapath layout
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        bank_o[b].calib[ch] = voted[b][ITEM_CALIB_BASE+ch][CALIB_W-1:0];
      end

      for (int f = 0; f < FILTERS; f++) begin
        for (int t = 0; t < TAPS; t++) begin
          bank_o[b].conv[f][t] = voted[b][ITEM_CONV_BASE+f*TAPS+t];
        end
      end

      for (int l = 0; l < LATENTS; l++) begin
        for (int o = 0; o < CONV_OUTPUTS; o++) begin
          bank_o[b].dense[l][o] = voted[b][ITEM_DENSE_BASE+l*CONV_OUTPUTS+o];
        end
      end

      bank_o[b].conv_shift  = voted[b][ITEM_CONV_SHIFT][SHIFT_W-1:0];
      bank_o[b].dense_shift = voted[b][ITEM_DENSE_SHIFT][SHIFT_W-1:0];
    end
  end

  // Assertions
`ifdef BAE_ASSERTIONS_ON
  bae_item_t read_stored;

  assign read_stored = item_mask(item_read_addr_i, 8'hFF);
`endif

  `BAE_ASSERT(a_readback_narrow_clear, (item_read_data_o & ~read_stored) == '0, clk_i, rst_ni)

endmodule
