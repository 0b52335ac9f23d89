// I2C master bus-functional model on an open-drain bus
module bae_i2c_master #(
    parameter int unsigned CLOCK_PERIOD_PS = 15625,
    parameter int unsigned MAX_SKEW = 8
) (
    input  logic clk_i,
    input  logic target_sda_oe_i,
    output logic scl_o,
    output logic sda_o
);

  // Timing in clock cycles. The lines reach the target scl_skew and sda_skew
  // cycles after they change on the bus.
  int unsigned                scl_low;
  int unsigned                scl_high;
  int unsigned                data_delay;
  int unsigned                data_setup;
  int unsigned                start_setup;
  int unsigned                start_hold;
  int unsigned                stop_setup;
  int unsigned                bus_free;
  int unsigned                scl_skew;
  int unsigned                sda_skew;

  // Conditions generated and protocol faults seen on the target's SDA
  logic                       busy;
  int unsigned                starts;
  int unsigned                stops;
  int unsigned                errors;

  // Open-drain bus. The target never drives SCL.
  logic                       master_scl;
  logic                       master_sda;
  logic                       bus_scl;
  logic                       bus_sda;
  logic        [MAX_SKEW-1:0] scl_line;
  logic        [MAX_SKEW-1:0] sda_line;

  assign bus_scl = master_scl;
  assign bus_sda = master_sda && !target_sda_oe_i;

  always @(posedge clk_i) begin
    scl_line <= {scl_line[MAX_SKEW-2:0], bus_scl};
    sda_line <= {sda_line[MAX_SKEW-2:0], bus_sda};
  end

  assign scl_o = (scl_skew == 0) ? bus_scl : scl_line[scl_skew-1];
  assign sda_o = (sda_skew == 0) ? bus_sda : sda_line[sda_skew-1];

  function automatic int unsigned cycles(input int unsigned ns);
    return (ns * 1000 + CLOCK_PERIOD_PS - 1) / CLOCK_PERIOD_PS;
  endfunction

  function automatic void set_times(input int unsigned low_ns, input int unsigned high_ns,
                                    input int unsigned setup_ns, input int unsigned start_ns,
                                    input int unsigned free_ns);
    scl_low     = cycles(low_ns);
    scl_high    = cycles(high_ns);
    data_setup  = cycles(setup_ns);
    start_setup = cycles(start_ns);
    start_hold  = cycles(start_ns);
    stop_setup  = cycles(start_ns);
    bus_free    = cycles(free_ns);
    data_delay  = 0;
    scl_skew    = 0;
    sda_skew    = 0;
  endfunction

  // Minimum times of the I2C-bus specification, rounded up to whole cycles
  function automatic void set_standard_mode();
    set_times(4700, 4000, 250, 4700, 4700);
    start_hold = cycles(4000);
    stop_setup = cycles(4000);
  endfunction

  function automatic void set_fast_mode();
    set_times(1300, 600, 100, 600, 1300);
  endfunction

  function automatic void set_fast_plus_mode();
    set_times(500, 260, 50, 260, 500);
  endfunction

  // Scenario timing in cycles: SCL low, SCL high, data delay, and the skew of
  // SCL (negative) or SDA (positive). An empty list keeps the present timing.
  function automatic void set_cycles(input int timing[$]);
    if (timing.size() == 0) return;
    scl_low    = timing[0];
    scl_high   = timing[1];
    data_delay = timing[2];
    scl_skew   = (timing[3] < 0) ? -timing[3] : 0;
    sda_skew   = (timing[3] > 0) ? timing[3] : 0;
  endfunction

  initial begin
    master_scl = 1'b1;
    master_sda = 1'b1;
    scl_line   = '1;
    sda_line   = '1;
    busy       = 1'b0;
    starts     = 0;
    stops      = 0;
    errors     = 0;
    set_fast_plus_mode();
  end

  // SCL falls, SDA takes value data_delay cycles later, SCL rises at the end
  // of the low time. Returns in the cycle of the rise.
  task automatic low_phase(input logic value);
    if (data_delay >= scl_low) begin
      $fatal(1, "%m: data delay %0d not inside SCL low time %0d", data_delay, scl_low);
    end
    @(posedge clk_i);
    master_scl <= 1'b0;
    if (data_delay == 0) begin
      master_sda <= value;
    end
    for (int unsigned k = 1; k < scl_low; k++) begin
      @(posedge clk_i);
      if (k == data_delay) begin
        master_sda <= value;
      end
    end
    @(posedge clk_i);
    master_scl <= 1'b1;
  endtask

  // One clock pulse. The bus is sampled in the last cycle of SCL high.
  task automatic clock_bit(input logic value, output logic sampled);
    low_phase(value);
    repeat (scl_high - 1) @(posedge clk_i);
    sampled = bus_sda;
  endtask

  // A repeated START when the bus is busy
  task automatic start_condition();
    if (!busy) begin
      @(posedge clk_i);
    end else begin
      low_phase(1'b1);
      repeat (start_setup) @(posedge clk_i);
    end
    master_sda <= 1'b0;
    busy = 1'b1;
    starts++;
    repeat (start_hold - 1) @(posedge clk_i);
  endtask

  task automatic stop_condition();
    low_phase(1'b0);
    repeat (stop_setup) @(posedge clk_i);
    master_sda <= 1'b1;
    busy = 1'b0;
    stops++;
    repeat (bus_free) @(posedge clk_i);
  endtask

  // ack is 1 when the target pulled SDA low in the ninth clock
  task automatic send_byte(input logic [7:0] value, output logic ack);
    logic sampled;
    for (int i = 7; i >= 0; i--) begin
      clock_bit(value[i], sampled);
    end
    clock_bit(1'b1, sampled);
    ack = !sampled;
  endtask

  task automatic receive_byte(input logic ack, output logic [7:0] value);
    logic sampled;
    for (int i = 7; i >= 0; i--) begin
      clock_bit(1'b1, sampled);
      value[i] = sampled;
    end
    clock_bit(!ack, sampled);
  endtask

  // Register write. Stops at the first byte not acknowledged.
  task automatic write_registers(input logic [6:0] address, input logic [15:0] register,
                                 input logic [7:0] data[$], output logic acks[$]);
    logic [7:0] bytes         [$];
    logic [7:0] address_write;
    logic       ack;
    address_write = {address, 1'b0};
    bytes = {address_write, register[15:8], register[7:0]};
    foreach (data[i]) bytes.push_back(data[i]);
    acks = {};

    start_condition();
    foreach (bytes[i]) begin
      send_byte(bytes[i], ack);
      acks.push_back(ack);
      if (!ack) break;
    end
    stop_condition();
  endtask

  // Register read: pointer write, repeated START, then count bytes, the last
  // one not acknowledged. acks holds the target's four acknowledges.
  task automatic read_registers(input logic [6:0] address, input logic [15:0] register,
                                input int unsigned count, output logic [7:0] data[$],
                                output logic acks[$]);
    logic [7:0] bytes         [$];
    logic [7:0] address_write;
    logic [7:0] address_read;
    logic [7:0] value;
    logic       ack;
    address_write = {address, 1'b0};
    address_read = {address, 1'b1};
    bytes = {address_write, register[15:8], register[7:0], address_read};
    data = {};
    acks = {};

    start_condition();
    foreach (bytes[i]) begin
      if (i == 3) begin
        start_condition();
      end
      send_byte(bytes[i], ack);
      acks.push_back(ack);
      if (!ack) break;
    end

    if (acks.size() == bytes.size() && ack) begin
      for (int unsigned n = 0; n < count; n++) begin
        receive_byte(n + 1 < count, value);
        data.push_back(value);
      end
    end
    stop_condition();
  endtask

  // Read from the current register address
  task automatic read_current(input logic [6:0] address, input int unsigned count,
                              output logic [7:0] data[$], output logic ack);
    logic [7:0] value;
    logic [7:0] address_read;
    address_read = {address, 1'b1};
    data = {};

    start_condition();
    send_byte(address_read, ack);
    if (ack) begin
      for (int unsigned n = 0; n < count; n++) begin
        receive_byte(n + 1 < count, value);
        data.push_back(value);
      end
    end
    stop_condition();
  endtask

  // Bytes as another master and target would leave them on the bus. The
  // ninth bit of byte i is pulled low when pulled[i] is set, as by a bystander
  // target's acknowledge or a reading master, and a repeated START goes
  // before byte i when restart[i] is set.
  task automatic raw_transfer(input logic [7:0] bytes[$], input logic pulled[$],
                              input logic restart[$]);
    logic sampled;

    start_condition();
    foreach (bytes[i]) begin
      if (restart[i] && i != 0) begin
        start_condition();
      end
      for (int k = 7; k >= 0; k--) begin
        clock_bit(bytes[i][k], sampled);
      end
      clock_bit(!pulled[i], sampled);
    end
    stop_condition();
  endtask

  // Target SDA checks: change only while SCL is low, and settle data_setup
  // cycles before SCL rises
  logic        scl_previous;
  logic        oe_previous;
  int unsigned oe_stable;

  initial begin
    scl_previous = 1'b1;
    oe_previous  = 1'b0;
    oe_stable    = 0;
  end

  // The first edges are skipped: with a random initial state the target's
  // flops settle to their reset values only once the clock runs. A bench
  // that starts with its reset released sets hold_checks until the reset.
  int unsigned edges_seen;
  bit          hold_checks = 1'b0;

  initial edges_seen = 0;

  always @(posedge clk_i) begin
    if (hold_checks) begin
      oe_stable = 0;
    end else if (edges_seen >= 4 && target_sda_oe_i !== oe_previous) begin
      if (bus_scl || scl_previous) begin
        errors++;
        $error("%m: target SDA changed while SCL was high");
      end
      oe_stable = 0;
    end else if (oe_stable < 32'hFFFF) begin
      oe_stable++;
    end

    if (!hold_checks && bus_scl && !scl_previous && oe_stable < data_setup) begin
      errors++;
      $error("%m: target SDA changed %0d cycles before SCL rose", oe_stable);
    end

    scl_previous = bus_scl;
    oe_previous  = target_sda_oe_i;
    if (edges_seen < 4) edges_seen++;
  end

endmodule
