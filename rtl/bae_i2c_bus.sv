`include "bae_assert.svh"

// Bus side of the I2C target. SCL and SDA are synchronized and glitch
// filtered, data bits are taken from the filtered SDA at each SCL rise, and
// START and STOP from a copy of SDA delayed by 8 cycles, so that a data change
// close to an SCL edge is never taken for either. A byte FSM matches the
// device address, loads the register pointer, hands each written byte to the
// register file and fetches each read byte at the SCL fall that starts it.
module bae_i2c_bus
  import bae_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  scl_i,
    input  logic                  sda_i,
    output logic                  sda_oe_o,
    input  logic [           6:0] address_i,
    output logic [REG_ADDR_W-1:0] pointer_o,
    output logic                  write_o,
    output logic [           7:0] write_data_o,
    input  logic                  write_accept_i,
    output logic                  read_o,
    input  logic [           7:0] read_data_i,
    output logic                  upset_o
);

  localparam int unsigned FILTER_SAMPLES = 5;
  localparam int unsigned FILTER_COUNT_W = $clog2(FILTER_SAMPLES);
  localparam int unsigned EDGE_DELAY = 8;
  localparam int unsigned BIT_COUNT_W = 4;
  localparam logic [BIT_COUNT_W-1:0] DATA_BITS = BIT_COUNT_W'(8);
  localparam logic [BIT_COUNT_W-1:0] ACK_BIT = BIT_COUNT_W'(9);
  localparam logic [6:0] GENERAL_CALL = 7'h00;

  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_ADDRESS,
    BUS_POINTER_HIGH,
    BUS_POINTER_LOW,
    BUS_WRITE,
    BUS_READ
  } bus_phase_e;

  typedef struct packed {
    logic                      level;
    logic [FILTER_COUNT_W-1:0] count;
  } line_filter_t;

  // Filtered levels and their recent history, newest at bit 0
  typedef struct packed {
    line_filter_t          scl;
    line_filter_t          sda;
    logic [EDGE_DELAY-1:0] scl_history;
    logic [EDGE_DELAY:0]   sda_history;
  } line_state_t;

  typedef struct packed {
    bus_phase_e             phase;
    logic [BIT_COUNT_W-1:0] bit_count;
    logic [7:0]             shift;
    logic                   sda_oe;
    logic [REG_ADDR_W-1:0]  pointer;
  } byte_state_t;

  // Both lines idle high out of reset
  localparam line_state_t LINE_RESET = '{
      scl: '{level: 1'b1, count: '0},
      sda: '{level: 1'b1, count: '0},
      scl_history: '1,
      sda_history: '1
  };

  localparam byte_state_t BYTE_RESET = '{
      phase: BUS_IDLE,
      bit_count: '0,
      shift: '0,
      sda_oe: 1'b0,
      pointer: '0
  };

  // A new level is taken after FILTER_SAMPLES consecutive samples that differ
  // from the current one
  function automatic line_filter_t filter_step(input line_filter_t filter, input logic sample);
    line_filter_t next;
    next = filter;
    if (sample == filter.level) begin
      next.count = '0;
    end else if (filter.count == FILTER_COUNT_W'(FILTER_SAMPLES - 1)) begin
      next.level = sample;
      next.count = '0;
    end else begin
      next.count = filter.count + 1'b1;
    end
    return next;
  endfunction

  // Synchronizers
  logic scl_sync;
  logic sda_sync;

  bae_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({scl_i, sda_i}),
      .q_o   ({scl_sync, sda_sync})
  );

  // Glitch filters and SDA delay
  line_state_t line_d;
  line_state_t line_q;
  logic        line_mismatch;

  always_comb begin
    line_d             = line_q;
    line_d.scl         = filter_step(line_q.scl, scl_sync);
    line_d.sda         = filter_step(line_q.sda, sda_sync);
    line_d.scl_history = {line_q.scl_history[EDGE_DELAY-2:0], line_q.scl.level};
    line_d.sda_history = {line_q.sda_history[EDGE_DELAY-1:0], line_q.sda.level};
  end

  bae_tmr_reg #(
      .WIDTH          ($bits(line_state_t)),
      .RESET_VALUE    (LINE_RESET),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_line_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (line_d),
      .q_o       (line_q),
      .mismatch_o(line_mismatch)
  );

  // Bus conditions
  logic scl;
  logic sda;
  logic scl_rise;
  logic scl_fall;
  logic sda_delayed;
  logic sda_delayed_previous;
  logic scl_at_sda_edge;
  logic start;
  logic stop;

  assign scl                  = line_q.scl.level;
  assign sda                  = line_q.sda.level;
  assign scl_rise             = scl && !line_q.scl_history[0];
  assign scl_fall             = !scl && line_q.scl_history[0];

  // The delayed SDA edge in this cycle is the undelayed edge of EDGE_DELAY
  // cycles ago, and SCL must have been high then and still be high now.
  assign sda_delayed          = line_q.sda_history[EDGE_DELAY-1];
  assign sda_delayed_previous = line_q.sda_history[EDGE_DELAY];
  assign scl_at_sda_edge      = line_q.scl_history[EDGE_DELAY-1];
  assign start                = scl && scl_at_sda_edge && sda_delayed_previous && !sda_delayed;
  assign stop                 = scl && scl_at_sda_edge && !sda_delayed_previous && sda_delayed;

  // Byte FSM
  byte_state_t state_d;
  byte_state_t state_q;
  logic        state_mismatch;
  logic        address_match;

  assign address_match = (state_q.shift[7:1] == address_i) && (state_q.shift[7:1] != GENERAL_CALL);

  always_comb begin
    state_d = state_q;
    write_o = 1'b0;
    read_o  = 1'b0;

    if (start) begin
      state_d.phase     = BUS_ADDRESS;
      state_d.bit_count = '0;
      state_d.sda_oe    = 1'b0;
    end else if (stop) begin
      state_d.phase     = BUS_IDLE;
      state_d.bit_count = '0;
      state_d.sda_oe    = 1'b0;
    end else if (state_q.phase != BUS_IDLE) begin

      // Every SCL rise shifts in SDA, the ACK bit included
      if (scl_rise) begin
        state_d.shift = {state_q.shift[6:0], sda};
        if (state_q.bit_count != ACK_BIT) begin
          state_d.bit_count = state_q.bit_count + 1'b1;
        end
      end

      // End of the eighth bit: acknowledge, commit or release
      if (scl_fall && state_q.bit_count == DATA_BITS) begin
        case (state_q.phase)
          BUS_ADDRESS: begin
            if (address_match) begin
              state_d.phase  = state_q.shift[0] ? BUS_READ : BUS_POINTER_HIGH;
              state_d.sda_oe = 1'b1;
            end else begin
              state_d.phase = BUS_IDLE;
            end
          end

          BUS_POINTER_HIGH: begin
            state_d.pointer[15:8] = state_q.shift;
            state_d.phase         = BUS_POINTER_LOW;
            state_d.sda_oe        = 1'b1;
          end

          BUS_POINTER_LOW: begin
            state_d.pointer[7:0] = state_q.shift;
            state_d.phase        = BUS_WRITE;
            state_d.sda_oe       = 1'b1;
          end

          BUS_WRITE: begin
            write_o         = 1'b1;
            state_d.pointer = state_q.pointer + 1'b1;
            if (write_accept_i) begin
              state_d.sda_oe = 1'b1;
            end else begin
              state_d.phase = BUS_IDLE;
            end
          end

          BUS_READ: state_d.sda_oe = 1'b0;

          default: state_d.phase = BUS_IDLE;
        endcase

        // End of the ACK bit. In a read the ACK bit shifted in is the master's,
        // or our own after the address byte, so both start the next byte.
      end else if (scl_fall && state_q.bit_count == ACK_BIT) begin
        state_d.bit_count = '0;
        state_d.sda_oe    = 1'b0;
        if (state_q.phase == BUS_READ) begin
          if (!state_q.shift[0]) begin
            read_o          = 1'b1;
            state_d.shift   = read_data_i;
            state_d.sda_oe  = !read_data_i[7];
            state_d.pointer = state_q.pointer + 1'b1;
          end else begin
            state_d.phase = BUS_IDLE;
          end
        end

        // Next read bit, already at the top of the shift register
      end else if (scl_fall && state_q.phase == BUS_READ) begin
        state_d.sda_oe = !state_q.shift[7];
      end
    end
  end

  bae_tmr_reg #(
      .WIDTH          ($bits(byte_state_t)),
      .RESET_VALUE    (BYTE_RESET),
      .CLOCK_ON_CHANGE(1'b1)
  ) u_byte_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Outputs
  assign sda_oe_o     = state_q.sda_oe;
  assign pointer_o    = state_q.pointer;
  assign write_data_o = state_q.shift;
  assign upset_o      = line_mismatch || state_mismatch;

  // Assertions
  `BAE_ASSERT(a_bit_count_in_range, state_q.bit_count <= ACK_BIT, clk_i, rst_ni)
  `BAE_ASSERT(a_phase_legal, state_q.phase <= BUS_READ, clk_i, rst_ni)
  `BAE_ASSERT(a_one_transfer_strobe, !(write_o && read_o), clk_i, rst_ni)
  `BAE_ASSERT(a_strobe_at_scl_fall, (write_o || read_o) |-> scl_fall, clk_i, rst_ni)
  `BAE_ASSERT(a_sda_changes_at_scl_fall, $changed(sda_oe_o) |-> $past(scl_fall || start || stop),
              clk_i, rst_ni)
  `BAE_ASSERT(a_no_drive_while_idle, state_q.phase == BUS_IDLE |-> !sda_oe_o, clk_i, rst_ni)

endmodule
