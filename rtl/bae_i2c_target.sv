`include "bae_assert.svh"

// I2C target: the bus protocol and the register file it reads and writes
module bae_i2c_target
  import bae_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  core_rst_ni,
    input  logic                  scl_i,
    input  logic                  sda_i,
    output logic                  sda_oe_o,
    input  logic            [6:0] address_i,
    input  bae_status_t           status_i,
    input  bae_events_t           events_i,
    input  logic            [1:0] bank_in_use_i,
    output bae_item_write_t       item_write_o,
    output logic                  item_read_bank_o,
    output bae_item_addr_t        item_read_addr_o,
    input  bae_item_t             item_read_data_i,
    output bae_config_t           config_o,
    output logic                  swap_request_o,
    output logic                  upset_o
);

  logic [REG_ADDR_W-1:0] pointer;
  logic                  write;
  logic [           7:0] write_data;
  logic                  write_accept;
  logic                  read;
  logic [           7:0] read_data;
  logic                  bus_upset;
  logic                  regs_upset;

  bae_i2c_bus u_bus (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scl_i         (scl_i),
      .sda_i         (sda_i),
      .sda_oe_o      (sda_oe_o),
      .address_i     (address_i),
      .pointer_o     (pointer),
      .write_o       (write),
      .write_data_o  (write_data),
      .write_accept_i(write_accept),
      .read_o        (read),
      .read_data_i   (read_data),
      .upset_o       (bus_upset)
  );

  bae_i2c_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_rst_ni     (core_rst_ni),
      .pointer_i       (pointer),
      .write_i         (write),
      .write_data_i    (write_data),
      .write_accept_o  (write_accept),
      .read_i          (read),
      .read_data_o     (read_data),
      .status_i        (status_i),
      .events_i        (events_i),
      .bank_in_use_i   (bank_in_use_i),
      .item_write_o    (item_write_o),
      .item_read_bank_o(item_read_bank_o),
      .item_read_addr_o(item_read_addr_o),
      .item_read_data_i(item_read_data_i),
      .config_o        (config_o),
      .swap_request_o  (swap_request_o),
      .upset_o         (regs_upset)
  );

  assign upset_o = bus_upset || regs_upset;

  `BAE_ASSERT(a_refused_not_written, (write && !write_accept) |-> !item_write_o.valid, clk_i,
              rst_ni)

endmodule
