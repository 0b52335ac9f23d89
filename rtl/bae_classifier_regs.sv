`include "bae_assert.svh"

// I2C target and register file of the classifier. The autoencoder's bus
// engine presents the register pointer with a write strobe in the commit
// cycle of each data byte and a read strobe in the fetch cycle of each read
// byte, and reads are decoded from the pointer alone. The registers sit in
// triplicated groups clocked on change, so that the decision counters do not
// clock the configuration and the fault counters. The lowest bytes of the
// decision counters move with every decision and have a group of their own,
// apart from the upper bytes and snapshots.
module bae_classifier_regs
  import bae_classifier_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         scl_i,
    input  logic                         sda_i,
    output logic                         sda_oe_o,
    input  logic                   [6:0] address_i,
    input  bae_classifier_status_t       status_i,
    input  bae_classifier_events_t       events_i,
    output bae_tree_write_t              tree_write_o,
    output logic                         read_bank_o,
    output bae_tree_item_t               read_item_o,
    input  logic                   [7:0] read_data_i,
    output bae_classifier_config_t       config_o,
    output logic                         upset_o
);

  localparam int unsigned LONG_COUNT_W = 32;
  localparam int unsigned SHORT_COUNT_W = 16;
  localparam int unsigned LONG_BYTES = LONG_COUNT_W / 8;
  localparam int unsigned WINDOW_SELECT_W = REGISTER_ADDR_W - BANK_ITEM_ADDR_W;

  // A counter and the upper bytes taken when its lowest byte was read
  typedef struct packed {
    logic [LONG_COUNT_W-1:0] count;
    logic [LONG_COUNT_W-9:0] snapshot;
  } long_counter_t;

  typedef struct packed {
    logic [SHORT_COUNT_W-1:0] count;
    logic [SHORT_COUNT_W-9:0] snapshot;
  } short_counter_t;

  typedef struct packed {
    logic             trigger_enable;
    logic [FLAGS-1:0] sticky;
  } control_t;

  typedef struct packed {
    long_counter_t frames;
    long_counter_t triggers;
  } decision_counters_t;

  typedef struct packed {
    logic [7:0] frames;
    logic [7:0] triggers;
  } decision_low_t;

  typedef struct packed {
    logic [LONG_COUNT_W-9:0] frames;
    logic [LONG_COUNT_W-9:0] frames_snapshot;
    logic [LONG_COUNT_W-9:0] triggers;
    logic [LONG_COUNT_W-9:0] triggers_snapshot;
  } decision_high_t;

  typedef struct packed {
    short_counter_t error_frames;
    short_counter_t stray_words;
    short_counter_t upsets;
  } fault_counters_t;

  function automatic long_counter_t long_step(input long_counter_t counter, input logic increment,
                                              input logic clear, input logic low_byte_read);
    long_counter_t next;
    next.count    = counter.count + LONG_COUNT_W'(increment);
    next.snapshot = low_byte_read ? counter.count[LONG_COUNT_W-1:8] : counter.snapshot;
    return clear ? '0 : next;
  endfunction

  function automatic short_counter_t short_step(input short_counter_t counter,
                                                input logic increment, input logic clear,
                                                input logic low_byte_read);
    short_counter_t next;
    next.count    = (increment && counter.count != '1) ? counter.count + 1'b1 : counter.count;
    next.snapshot = low_byte_read ? counter.count[SHORT_COUNT_W-1:8] : counter.snapshot;
    return clear ? '0 : next;
  endfunction

  // Byte of a long counter as read, the lowest live and the others from the snapshot
  function automatic logic [7:0] long_byte(input long_counter_t counter, input int unsigned index);
    if (index == 0) return counter.count[7:0];
    return counter.snapshot[8*(index-1)+:8];
  endfunction

  // Bus engine
  logic [REGISTER_ADDR_W-1:0] pointer;
  logic                       write;
  logic [                7:0] write_data;
  logic                       write_accept;
  logic                       read;
  logic [                7:0] read_data;
  logic                       bus_upset;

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

  // Address decode
  logic           control_write;
  logic           sticky_write;
  logic           clear_write;
  logic           window;
  logic           window_bank;
  bae_tree_item_t item;
  logic           item_mapped;
  logic           refused;

  assign control_write = write && pointer == ADDR_CONTROL;
  assign sticky_write = write && pointer == ADDR_STICKY;
  assign clear_write = write && pointer == ADDR_CLEAR;

  assign window_bank = pointer[REGISTER_ADDR_W-1-:WINDOW_SELECT_W] ==
                       ADDR_BANK1_BASE[REGISTER_ADDR_W-1-:WINDOW_SELECT_W];
  assign window = window_bank || pointer[REGISTER_ADDR_W-1-:WINDOW_SELECT_W] ==
                                 ADDR_BANK0_BASE[REGISTER_ADDR_W-1-:WINDOW_SELECT_W];
  assign item = pointer[BANK_ITEM_ADDR_W-1:0];
  assign item_mapped = window && item < BANK_ITEM_ADDR_W'(BANK_ITEMS);

  // Item writes are checked against the banks in use in the commit cycle
  assign refused = write && item_mapped && status_i.bank_in_use[window_bank];
  assign write_accept = !refused;

  always_comb begin
    tree_write_o       = '0;
    tree_write_o.valid = write && item_mapped && !status_i.bank_in_use[window_bank];
    tree_write_o.bank  = window_bank;
    tree_write_o.item  = item;
    tree_write_o.data  = write_data;
  end

  assign read_bank_o = window_bank;
  assign read_item_o = item;

  // Next register state
  control_t                       control_d;
  control_t                       control_q;
  decision_counters_t             decision_d;
  decision_counters_t             decision_q;
  decision_low_t                  decision_low_d;
  decision_low_t                  decision_low_q;
  decision_high_t                 decision_high_d;
  decision_high_t                 decision_high_q;
  fault_counters_t                fault_d;
  fault_counters_t                fault_q;
  logic                           clear_counters;
  logic                           clear_upsets;
  logic               [FLAGS-1:0] sticky_set;
  logic               [FLAGS-1:0] sticky_clear;

  always_comb begin
    clear_counters                 = clear_write && write_data[CLEAR_COUNTERS];
    clear_upsets                   = clear_write && write_data[CLEAR_UPSETS];

    sticky_set                     = '0;
    sticky_set[FLAG_WRITE_REFUSED] = refused;
    sticky_set[FLAG_SYNC_ERROR]    = events_i.sync_error;
    sticky_set[FLAG_CRC_ERROR]     = events_i.crc_error;
    sticky_set[FLAG_CUT_FRAME]     = events_i.cut;
    sticky_clear                   = sticky_write ? write_data[FLAGS-1:0] : '0;

    // Configuration and sticky flags; a set wins over a clear in the same cycle
    control_d                      = control_q;
    if (control_write) begin
      control_d.trigger_enable = write_data[CONTROL_TRIGGER_ENABLE];
    end
    control_d.sticky = (control_q.sticky & ~sticky_clear) | sticky_set;

    // Counters; a clear wins over an event in the same cycle
    decision_d.frames = long_step(decision_q.frames, events_i.decided, clear_counters,
                                  read && pointer == ADDR_FRAMES);
    decision_d.triggers = long_step(decision_q.triggers, events_i.trigger, clear_counters,
                                    read && pointer == ADDR_TRIGGERS);

    fault_d.error_frames = short_step(
      fault_q.error_frames,
      events_i.error_frame,
      clear_counters,
      read && pointer == ADDR_ERROR_FRAMES
    );
    fault_d.stray_words = short_step(fault_q.stray_words, events_i.stray, clear_counters,
                                     read && pointer == ADDR_STRAY_WORDS);
    fault_d.upsets =
        short_step(fault_q.upsets, events_i.upset, clear_upsets, read && pointer == ADDR_UPSETS);
  end

  // Decision counters in their two groups
  always_comb begin
    decision_low_d.frames             = decision_d.frames.count[7:0];
    decision_low_d.triggers           = decision_d.triggers.count[7:0];
    decision_high_d.frames            = decision_d.frames.count[LONG_COUNT_W-1:8];
    decision_high_d.frames_snapshot   = decision_d.frames.snapshot;
    decision_high_d.triggers          = decision_d.triggers.count[LONG_COUNT_W-1:8];
    decision_high_d.triggers_snapshot = decision_d.triggers.snapshot;

    decision_q.frames.count           = {decision_high_q.frames, decision_low_q.frames};
    decision_q.frames.snapshot        = decision_high_q.frames_snapshot;
    decision_q.triggers.count         = {decision_high_q.triggers, decision_low_q.triggers};
    decision_q.triggers.snapshot      = decision_high_q.triggers_snapshot;
  end

  logic control_upset;
  logic decision_upset;
  logic decision_high_upset;
  logic fault_upset;

  bae_tmr_reg #(
      .WIDTH          ($bits(control_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(decision_low_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_decision_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (decision_low_d),
      .q_o       (decision_low_q),
      .mismatch_o(decision_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(decision_high_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_decision_high (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (decision_high_d),
      .q_o       (decision_high_q),
      .mismatch_o(decision_high_upset)
  );

  bae_tmr_reg #(
      .WIDTH          ($bits(fault_counters_t)),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_fault_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fault_d),
      .q_o       (fault_q),
      .mismatch_o(fault_upset)
  );

  // Read data, decoded from the pointer alone
  always_comb begin
    read_data = 8'h00;

    case (pointer)
      ADDR_ID:                  read_data = CLASSIFIER_ID;
      ADDR_VERSION:             read_data = CLASSIFIER_VERSION;
      ADDR_BUILD_FEATURES:      read_data = 8'(FEATURES);
      ADDR_BUILD_TREES:         read_data = 8'(TREES);
      ADDR_BUILD_DEPTH:         read_data = 8'(DEPTH);
      ADDR_BUILD_LATENCY:       read_data = 8'(DECISION_LATENCY);
      ADDR_CONTROL:             read_data[CONTROL_TRIGGER_ENABLE] = control_q.trigger_enable;
      ADDR_STATUS: begin
        read_data[STATUS_LATEST_BANK]  = status_i.latest_bank;
        read_data[STATUS_BANK0_IN_USE] = status_i.bank_in_use[0];
        read_data[STATUS_BANK1_IN_USE] = status_i.bank_in_use[1];
      end
      ADDR_STICKY:              read_data = 8'(control_q.sticky);
      ADDR_ERROR_FRAMES:        read_data = fault_q.error_frames.count[7:0];
      ADDR_ERROR_FRAMES + 1'b1: read_data = fault_q.error_frames.snapshot;
      ADDR_STRAY_WORDS:         read_data = fault_q.stray_words.count[7:0];
      ADDR_STRAY_WORDS + 1'b1:  read_data = fault_q.stray_words.snapshot;
      ADDR_UPSETS:              read_data = fault_q.upsets.count[7:0];
      ADDR_UPSETS + 1'b1:       read_data = fault_q.upsets.snapshot;
      default:                  ;
    endcase

    for (int i = 0; i < LONG_BYTES; i++) begin
      if (pointer == ADDR_FRAMES + REGISTER_ADDR_W'(i)) begin
        read_data = long_byte(decision_q.frames, i);
      end
      if (pointer == ADDR_TRIGGERS + REGISTER_ADDR_W'(i)) begin
        read_data = long_byte(decision_q.triggers, i);
      end
    end

    if (item_mapped) begin
      read_data = read_data_i;
    end
  end

  assign config_o.trigger_enable = control_q.trigger_enable;
  assign upset_o = bus_upset || control_upset || decision_upset || decision_high_upset || fault_upset;

  // Assertions
  `BAE_ASSERT(a_one_access_per_cycle, !(write && read), clk_i, rst_ni)
  `BAE_ASSERT(a_tree_write_not_in_use,
              tree_write_o.valid |-> !status_i.bank_in_use[tree_write_o.bank], clk_i, rst_ni)
  `BAE_ASSERT(a_tree_write_mapped, tree_write_o.valid |-> 32'(tree_write_o.item) < BANK_ITEMS,
              clk_i, rst_ni)
  `BAE_ASSERT(a_refused_not_written, (write && !write_accept) |-> !tree_write_o.valid, clk_i,
              rst_ni)
  `BAE_ASSERT(a_enable_on_write, !$past(control_write) |-> $stable(config_o.trigger_enable), clk_i,
              rst_ni)

endmodule
