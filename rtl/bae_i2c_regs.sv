`include "bae_assert.svh"

// Register file behind the I2C target. The bus side presents the register
// pointer with a write strobe in the commit cycle of each data byte and a read
// strobe in the cycle a read byte is fetched. Reads are decoded from the
// pointer alone, so the weight store sees the item address long before the
// fetch. Status counters and sticky flags are held clear while the frame path
// is in fast reset.
module bae_i2c_regs
  import bae_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             core_rst_ni,
    input  logic            [REG_ADDR_W-1:0] pointer_i,
    input  logic                             write_i,
    input  logic            [           7:0] write_data_i,
    output logic                             write_accept_o,
    input  logic                             read_i,
    output logic            [           7:0] read_data_o,
    input  bae_status_t                      status_i,
    input  bae_events_t                      events_i,
    input  logic            [           1:0] bank_in_use_i,
    output bae_item_write_t                  item_write_o,
    output logic                             item_read_bank_o,
    output bae_item_addr_t                   item_read_addr_o,
    input  bae_item_t                        item_read_data_i,
    output bae_config_t                      config_o,
    output logic                             swap_request_o,
    output logic                             upset_o
);

  localparam int unsigned STICKY_BITS = STICKY_REPHASE + 1;
  localparam int unsigned WIDE_COUNT_W = 16;
  localparam int unsigned NARROW_COUNT_W = 8;
  localparam int unsigned LANE_ERRORS_LOW = 0;
  localparam int unsigned LANE_ERRORS_HIGH = 1;
  localparam int unsigned LANE_LOSSES = 2;
  localparam int unsigned STATUS_ACTIVE_BANK = 0;
  localparam int unsigned STATUS_SWAP_PENDING = 1;
  localparam int unsigned STATUS_SEQ_RUN = 2;
  localparam int unsigned STATUS_FCMD_LOCKED = 3;
  localparam logic [REG_ADDR_W-1:0] REG_FCMD_ERRORS_HIGH = REG_FCMD_ERRORS + 1'b1;
  localparam logic [REG_ADDR_W-1:0] REG_UPSETS_HIGH = REG_UPSETS + 1'b1;

  // A 16-bit counter and the high byte taken when its low byte was read
  typedef struct packed {
    logic [WIDE_COUNT_W-1:0] count;
    logic [7:0]              high_snapshot;
  } wide_counter_t;

  typedef struct packed {
    logic [LANES-1:0]                     lane_enable;
    logic [STICKY_BITS-1:0]               sticky;
    wide_counter_t [LANES-1:0]            lane_errors;
    logic [LANES-1:0][NARROW_COUNT_W-1:0] lane_losses;
    wide_counter_t                        fcmd_errors;
    wide_counter_t                        upsets;
  } regs_t;

  localparam regs_t REGS_RESET = '{
      lane_enable: '1,
      sticky: '0,
      lane_errors: '0,
      lane_losses: '0,
      fcmd_errors: '0,
      upsets: '0
  };

  function automatic logic [REG_ADDR_W-1:0] lane_address(input int unsigned lane,
                                                         input int unsigned offset);
    return REG_LANE_BASE + REG_ADDR_W'(REG_LANE_STRIDE * lane + offset);
  endfunction

  function automatic logic [WIDE_COUNT_W-1:0] count_wide(input logic [WIDE_COUNT_W-1:0] count,
                                                         input logic increment);
    return (increment && count != '1) ? count + 1'b1 : count;
  endfunction

  function automatic logic [NARROW_COUNT_W-1:0] count_narrow(input logic [NARROW_COUNT_W-1:0] count,
                                                             input logic increment);
    return (increment && count != '1) ? count + 1'b1 : count;
  endfunction

  function automatic wide_counter_t wide_counter_step(input wide_counter_t counter,
                                                      input logic increment, input logic clear,
                                                      input logic low_byte_read);
    wide_counter_t next;
    next.count = count_wide(counter.count, increment);
    next.high_snapshot = low_byte_read ? counter.count[15:8] : counter.high_snapshot;
    return clear ? '0 : next;
  endfunction

  regs_t          regs_d;
  regs_t          regs_q;

  // Address decode
  logic           status_held;
  logic           control_write;
  logic           sticky_write;
  logic           enable_write;
  logic           window;
  logic           window_bank;
  bae_item_addr_t item;
  logic           item_mapped;
  logic           refused;

  assign status_held = !core_rst_ni;
  assign control_write = write_i && pointer_i == REG_CONTROL;
  assign sticky_write = write_i && pointer_i == REG_STICKY;
  assign enable_write = write_i && pointer_i == REG_LANE_ENABLE;

  assign window_bank = pointer_i[REG_ADDR_W-1:ITEM_ADDR_W] ==
                       REG_BANK1_BASE[REG_ADDR_W-1:ITEM_ADDR_W];
  assign window = window_bank || pointer_i[REG_ADDR_W-1:ITEM_ADDR_W] ==
                                 REG_BANK0_BASE[REG_ADDR_W-1:ITEM_ADDR_W];
  assign item = pointer_i[ITEM_ADDR_W-1:0];
  assign item_mapped = window && 32'(item) < ITEMS;

  // Bank writes are checked against the banks in use in the commit cycle
  assign refused = write_i && item_mapped && bank_in_use_i[window_bank];
  assign write_accept_o = !refused;

  always_comb begin
    item_write_o       = '0;
    item_write_o.valid = write_i && item_mapped && !bank_in_use_i[window_bank];
    item_write_o.bank  = window_bank;
    item_write_o.item  = item;
    item_write_o.data  = item_mask(item, write_data_i);
  end

  assign item_read_bank_o = window_bank;
  assign item_read_addr_o = item;
  assign swap_request_o   = control_write && write_data_i[CONTROL_SWAP];

  // Next register state
  logic                   clear_status;
  logic                   clear_upsets;
  logic [STICKY_BITS-1:0] sticky_set;
  logic [STICKY_BITS-1:0] sticky_clear;
  logic                   lane_low_read;
  logic                   fcmd_low_read;
  logic                   upsets_low_read;

  always_comb begin
    clear_status = status_held || (control_write && write_data_i[CONTROL_CLEAR_COUNTERS]);
    clear_upsets = control_write && write_data_i[CONTROL_CLEAR_UPSETS];

    sticky_set = '0;
    sticky_set[STICKY_WRITE_REFUSED] = refused;
    sticky_set[STICKY_LANE_ERROR] = |events_i.lane_error;
    sticky_set[STICKY_LANE_LOSS] = |events_i.lane_loss;
    sticky_set[STICKY_FCMD_INVALID] = events_i.fcmd_invalid;
    sticky_set[STICKY_REPHASE] = events_i.rephase;
    sticky_clear = sticky_write ? write_data_i[STICKY_BITS-1:0] : '0;

    regs_d = regs_q;

    if (enable_write) begin
      regs_d.lane_enable = write_data_i[LANES-1:0];
    end

    // A set in the cycle of a write-1-to-clear wins, a fast reset wins over both
    regs_d.sticky = status_held ? '0 : (regs_q.sticky & ~sticky_clear) | sticky_set;

    for (int l = 0; l < LANES; l++) begin
      lane_low_read = read_i && pointer_i == lane_address(l, LANE_ERRORS_LOW);
      regs_d.lane_errors[l] = wide_counter_step(regs_q.lane_errors[l], events_i.lane_error[l],
                                                clear_status, lane_low_read);
      regs_d.lane_losses[l] = clear_status ? '0 :
          count_narrow(regs_q.lane_losses[l], events_i.lane_loss[l]);
    end

    fcmd_low_read = read_i && pointer_i == REG_FCMD_ERRORS;
    regs_d.fcmd_errors =
        wide_counter_step(regs_q.fcmd_errors, events_i.fcmd_invalid, clear_status, fcmd_low_read);

    upsets_low_read = read_i && pointer_i == REG_UPSETS;
    regs_d.upsets = wide_counter_step(regs_q.upsets, events_i.upset, clear_upsets, upsets_low_read);
  end

  logic regs_mismatch;

  bae_tmr_reg #(
      .WIDTH          ($bits(regs_t)),
      .RESET_VALUE    (REGS_RESET),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (regs_d),
      .q_o       (regs_q),
      .mismatch_o(regs_mismatch)
  );

  // Read data, decoded from the pointer alone. Counters and snapshots that the
  // fast reset clears read 0 from its first cycle on, before the clear has
  // reached them.
  always_comb begin
    read_data_o = 8'h00;

    case (pointer_i)
      REG_ID:               read_data_o = ID_VALUE;
      REG_VERSION:          read_data_o = VERSION_VALUE;
      REG_BUILD_LANES:      read_data_o = 8'(LANES);
      REG_BUILD_LATENTS:    read_data_o = 8'(LATENTS);
      REG_STATUS: begin
        read_data_o[STATUS_ACTIVE_BANK]  = status_i.active_bank;
        read_data_o[STATUS_SWAP_PENDING] = status_i.swap_pending;
        read_data_o[STATUS_SEQ_RUN]      = status_i.seq_run;
        read_data_o[STATUS_FCMD_LOCKED]  = status_i.fcmd_locked;
      end
      REG_STICKY:           read_data_o = status_held ? 8'h00 : 8'(regs_q.sticky);
      REG_LANE_ENABLE:      read_data_o = 8'(regs_q.lane_enable);
      REG_LANE_LOCK:        read_data_o = 8'(status_i.lane_locked);
      REG_LANE_DESKEW:      read_data_o = 8'(status_i.lane_deskew);
      REG_FCMD_ERRORS:      read_data_o = status_held ? 8'h00 : regs_q.fcmd_errors.count[7:0];
      REG_FCMD_ERRORS_HIGH: read_data_o = status_held ? 8'h00 : regs_q.fcmd_errors.high_snapshot;
      REG_UPSETS:           read_data_o = regs_q.upsets.count[7:0];
      REG_UPSETS_HIGH:      read_data_o = regs_q.upsets.high_snapshot;
      default:              ;
    endcase

    for (int l = 0; l < LANES; l++) begin
      if (pointer_i == lane_address(l, LANE_ERRORS_LOW)) begin
        read_data_o = status_held ? 8'h00 : regs_q.lane_errors[l].count[7:0];
      end
      if (pointer_i == lane_address(l, LANE_ERRORS_HIGH)) begin
        read_data_o = status_held ? 8'h00 : regs_q.lane_errors[l].high_snapshot;
      end
      if (pointer_i == lane_address(l, LANE_LOSSES)) begin
        read_data_o = status_held ? 8'h00 : regs_q.lane_losses[l];
      end
    end

    if (item_mapped) begin
      read_data_o = item_readback(item, item_read_data_i);
    end
  end

  assign config_o.lane_enable = regs_q.lane_enable;
  assign upset_o = regs_mismatch;

  // Assertions
  `BAE_ASSERT(a_one_access_per_cycle, !(write_i && read_i), clk_i, rst_ni)
  `BAE_ASSERT(a_item_write_not_in_use, item_write_o.valid |-> !bank_in_use_i[item_write_o.bank],
              clk_i, rst_ni)
  `BAE_ASSERT(a_item_write_mapped, item_write_o.valid |-> 32'(item_write_o.item) < ITEMS, clk_i,
              rst_ni)
  `BAE_ASSERT(a_swap_on_write, swap_request_o |-> write_i, clk_i, rst_ni)
  `BAE_ASSERT(a_lane_enable_on_write, !$past(enable_write) |-> $stable(config_o.lane_enable),
              clk_i, rst_ni)
  `BAE_ASSERT(a_sticky_held_clear, $past(status_held) |-> regs_q.sticky == '0, clk_i, rst_ni)
  `BAE_ASSERT(a_fcmd_errors_held_clear, $past(status_held) |-> regs_q.fcmd_errors == '0, clk_i,
              rst_ni)

endmodule
