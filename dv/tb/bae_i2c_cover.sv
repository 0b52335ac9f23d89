// Register-map cover points, bound into bae_i2c_target so that the unit test
// and the top-level cases both count
module bae_i2c_cover
  import bae_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  core_rst_ni,
    input logic [REG_ADDR_W-1:0] pointer_i,
    input logic                  write_i,
    input logic                  write_accept_i,
    input logic                  read_i,
    input bae_item_write_t       item_write_i
);

  localparam logic [REG_ADDR_W-1:0] UNMAPPED = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] WINDOW_SIZE = 16'h1000;

  logic window0;
  logic window1;
  logic mapped_item;

  assign window0 = pointer_i >= REG_BANK0_BASE && pointer_i < REG_BANK0_BASE + WINDOW_SIZE;
  assign window1 = pointer_i >= REG_BANK1_BASE && pointer_i < REG_BANK1_BASE + WINDOW_SIZE;
  assign mapped_item = 32'(pointer_i[ITEM_ADDR_W-1:0]) < ITEMS;

  // Every register read and written, read-only ones included
  `define BAE_COVER_REGISTER(name, address) \
    c_read_``name: cover property (@(posedge clk_i) rst_ni && read_i && pointer_i == (address)); \
    c_write_``name: cover property (@(posedge clk_i) rst_ni && write_i && pointer_i == (address));

  `BAE_COVER_REGISTER(id, REG_ID)
  `BAE_COVER_REGISTER(version, REG_VERSION)
  `BAE_COVER_REGISTER(build_lanes, REG_BUILD_LANES)
  `BAE_COVER_REGISTER(build_latents, REG_BUILD_LATENTS)
  `BAE_COVER_REGISTER(control, REG_CONTROL)
  `BAE_COVER_REGISTER(status, REG_STATUS)
  `BAE_COVER_REGISTER(sticky, REG_STICKY)
  `BAE_COVER_REGISTER(lane_enable, REG_LANE_ENABLE)
  `BAE_COVER_REGISTER(lane_lock, REG_LANE_LOCK)
  `BAE_COVER_REGISTER(lane_deskew, REG_LANE_DESKEW)
  `BAE_COVER_REGISTER(fcmd_errors_lo, REG_FCMD_ERRORS)
  `BAE_COVER_REGISTER(fcmd_errors_hi, REG_FCMD_ERRORS + 1'b1)
  `BAE_COVER_REGISTER(upsets_lo, REG_UPSETS)
  `BAE_COVER_REGISTER(upsets_hi, REG_UPSETS + 1'b1)
  `BAE_COVER_REGISTER(unmapped, UNMAPPED)

  `define BAE_COVER_LANE_REGISTERS(l) \
    `BAE_COVER_REGISTER(lane``l``_errors_lo, REG_LANE_BASE + REG_ADDR_W'(REG_LANE_STRIDE * l)) \
    `BAE_COVER_REGISTER(lane``l``_errors_hi, REG_LANE_BASE + REG_ADDR_W'(REG_LANE_STRIDE * l + 1)) \
    `BAE_COVER_REGISTER(lane``l``_losses, REG_LANE_BASE + REG_ADDR_W'(REG_LANE_STRIDE * l + 2))

  `BAE_COVER_LANE_REGISTERS(0)
  if (LANES > 1) begin : g_lane1
    `BAE_COVER_LANE_REGISTERS(1)
  end
  if (LANES > 2) begin : g_lane2
    `BAE_COVER_LANE_REGISTERS(2)
  end

  `undef BAE_COVER_LANE_REGISTERS
  `undef BAE_COVER_REGISTER

  // Bank windows: items written and read, refused writes, addresses past the last item
  c_write_bank0_item: cover property (@(posedge clk_i)
      item_write_i.valid && !item_write_i.bank);
  c_write_bank1_item: cover property (@(posedge clk_i)
      item_write_i.valid && item_write_i.bank);
  c_read_bank0_item: cover property (@(posedge clk_i) rst_ni && read_i && window0 && mapped_item);
  c_read_bank1_item: cover property (@(posedge clk_i) rst_ni && read_i && window1 && mapped_item);
  c_write_refused_bank0: cover property (@(posedge clk_i)
      rst_ni && write_i && !write_accept_i && window0);
  c_write_refused_bank1: cover property (@(posedge clk_i)
      rst_ni && write_i && !write_accept_i && window1);
  c_write_refused_in_fast_reset: cover property (@(posedge clk_i)
      rst_ni && !core_rst_ni && write_i && !write_accept_i);
  c_write_past_items: cover property (@(posedge clk_i)
      rst_ni && write_i && (window0 || window1) && !mapped_item);
  c_read_past_items: cover property (@(posedge clk_i)
      rst_ni && read_i && (window0 || window1) && !mapped_item);

endmodule

bind bae_i2c_target bae_i2c_cover u_i2c_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .core_rst_ni   (core_rst_ni),
    .pointer_i     (pointer),
    .write_i       (write),
    .write_accept_i(write_accept),
    .read_i        (read),
    .item_write_i  (item_write_o)
);
