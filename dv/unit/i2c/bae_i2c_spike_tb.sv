// Spikes on SCL and SDA, placed in real time against the clock edges
module bae_i2c_spike_tb;
  import bae_pkg::*;

  localparam int CLOCK_PERIOD_PS = 15625;
  localparam int CLOCK_LOW_PS = 7812;
  localparam logic [6:0] TARGET_ADDRESS = 7'h2C;
  localparam logic [15:0] REGISTER = 16'h2010;
  localparam logic [7:0] FIRST_DATA = 8'h5A;
  localparam logic [7:0] SECOND_DATA = 8'hA5;
  localparam int BYTE_BITS = 9;
  localparam int ADDRESS_BYTE = 0;
  localparam int DATA_BYTE = 3;

  // SCL low and high of 40 cycles (800 kHz) leave room for the longest spike
  // and the filter's recovery from it inside one half of an SCL period
  localparam int SCL_CYCLES = 40;

  // The spike starts just before the clock edge this many cycles after the
  // SCL edge at the pin, once the filter has settled on the new level
  localparam int SPIKE_EDGE = 12;
  localparam int QUIET_CYCLES = 40;

  // The filter takes a level after five equal samples, so a spike of up to
  // four periods never passes and one of over five always does
  localparam int SUPPRESSED_PS = 4 * CLOCK_PERIOD_PS;
  localparam int PASSING_PS = 5 * CLOCK_PERIOD_PS;
  localparam int WIDTHS_PS[6] = '{10000, 47900, 50000, 55000, 62000, 80000};
  localparam int PHASES = 8;

  typedef enum int {
    SCL_LOW_PULSE,
    SCL_HIGH_PULSE,
    SDA_PULSE
  } spike_kind_e;

  // Clock and device under test
  logic            clk;
  logic            rst_n;
  logic            line_scl;
  logic            line_sda;
  logic            scl_spike;
  logic            sda_spike;
  logic            scl;
  logic            sda;
  logic            sda_oe;
  bae_item_write_t item_write;
  logic            item_read_bank;
  bae_item_addr_t  item_read_addr;
  bae_config_t     config_q;
  logic            swap_request;
  logic            upset;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_LOW_PS) clk = 1'b1;
      #(CLOCK_PERIOD_PS - CLOCK_LOW_PS) clk = 1'b0;
    end
  end

  assign scl = line_scl ^ scl_spike;
  assign sda = line_sda ^ sda_spike;

  bae_i2c_target u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_rst_ni     (rst_n),
      .scl_i           (scl),
      .sda_i           (sda),
      .sda_oe_o        (sda_oe),
      .address_i       (TARGET_ADDRESS),
      .status_i        ('0),
      .events_i        ('0),
      .bank_in_use_i   (2'b00),
      .item_write_o    (item_write),
      .item_read_bank_o(item_read_bank),
      .item_read_addr_o(item_read_addr),
      .item_read_data_i('0),
      .config_o        (config_q),
      .swap_request_o  (swap_request),
      .upset_o         (upset)
  );

  bae_i2c_master #(
      .CLOCK_PERIOD_PS(CLOCK_PERIOD_PS)
  ) u_master (
      .clk_i          (clk),
      .target_sda_oe_i(sda_oe),
      .scl_o          (line_scl),
      .sda_o          (line_sda)
  );

  int failures;

  function automatic void fail(input string message);
    failures++;
    $error("%0t ps: %s", $time, message);
  endfunction

  // Outcome at the target: conditions seen and bytes committed
  int unsigned  starts_seen;
  int unsigned  stops_seen;
  logic  [23:0] commits     [$];
  longint       edge_time;

  always @(posedge clk) edge_time = $time;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_dut.u_bus.start) starts_seen++;
      if (u_dut.u_bus.stop) stops_seen++;
      if (u_dut.u_bus.write_o) commits.push_back({u_dut.u_bus.pointer_o, u_dut.u_bus.write_data_o});
    end
  end

  // One spike in bit bit_index of byte byte_index, counted from the START.
  // An SCL high pulse goes into the low half of that bit, the others into
  // its high half.
  task automatic inject(input spike_kind_e kind, input int byte_index, input int bit_index,
                        input int lead_ps, input int width_ps);
    int edge_count;
    edge_count = BYTE_BITS * byte_index + bit_index + 1;
    if (kind == SCL_HIGH_PULSE) begin
      repeat (edge_count) @(negedge line_scl);
    end else begin
      repeat (edge_count) @(posedge line_scl);
    end
    repeat (SPIKE_EDGE - 1) @(posedge clk);
    #(CLOCK_PERIOD_PS - lead_ps);
    if ($time - edge_time != 64'(CLOCK_PERIOD_PS - lead_ps)) begin
      fail($sformatf("spike starts %0d ps after an edge, not %0d", $time - edge_time,
                     CLOCK_PERIOD_PS - lead_ps));
    end

    if (kind == SDA_PULSE) sda_spike = 1'b1;
    else scl_spike = 1'b1;
    #(width_ps);
    sda_spike = 1'b0;
    scl_spike = 1'b0;
  endtask

  function automatic string kind_name(input spike_kind_e kind);
    case (kind)
      SCL_LOW_PULSE:  return "SCL low pulse";
      SCL_HIGH_PULSE: return "SCL high pulse";
      default:        return "SDA pulse";
    endcase
  endfunction

  function automatic string ack_text(input logic acks[$]);
    string text;
    text = "";
    foreach (acks[i]) text = {text, acks[i] ? "A" : "N"};
    return text;
  endfunction

  function automatic string commit_text(input logic [23:0] bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf(" %h:%h", bytes[i][23:8], bytes[i][7:0])};
    return (bytes.size() == 0) ? " none" : text;
  endfunction

  // One write of two data bytes with one spike. outcome is empty when the
  // target saw the transfer exactly as the master made it.
  task automatic trial(input spike_kind_e kind, input int byte_index, input int bit_index,
                       input int lead_ps, input int width_ps, output string outcome);
    logic        acks          [$];
    logic  [7:0] data          [$];
    logic [23:0] expected      [$];
    int unsigned errors_before;

    data = '{FIRST_DATA, SECOND_DATA};
    expected = '{{REGISTER, FIRST_DATA}, {REGISTER + 16'd1, SECOND_DATA}};
    starts_seen = 0;
    stops_seen = 0;
    commits = {};
    errors_before = u_master.errors;

    // The master's SDA checks would stop the run on a spike that passes
    u_master.hold_checks = width_ps > SUPPRESSED_PS;

    fork
      u_master.write_registers(TARGET_ADDRESS, REGISTER, data, acks);
      inject(kind, byte_index, bit_index, lead_ps, width_ps);
    join
    repeat (QUIET_CYCLES) @(posedge clk);
    u_master.hold_checks = 1'b0;

    outcome = "";
    if (acks != '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1}) begin
      outcome = {outcome, "; acknowledges ", ack_text(acks)};
    end
    if (commits != expected) outcome = {outcome, "; committed", commit_text(commits)};
    if (starts_seen != 1 || stops_seen != 1) begin
      outcome = {outcome, $sformatf("; %0d START and %0d STOP", starts_seen, stops_seen)};
    end
    if (u_master.errors != errors_before) outcome = {outcome, "; SDA driven while SCL was high"};
  endtask

  // Every width at every phase, the bit moving with both
  task automatic sweep(input spike_kind_e kind, input int byte_index);
    string byte_name;
    int    suppressed;
    int    passed;
    byte_name = (byte_index == ADDRESS_BYTE) ? "address byte" : "data byte";
    suppressed = 0;
    passed = 0;

    for (int w = 0; w < $size(WIDTHS_PS); w++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        int    lead_ps;
        int    bit_index;
        string outcome;
        string name;
        lead_ps = 1000 + phase * CLOCK_PERIOD_PS / PHASES;
        bit_index = (phase + 3 * w) % 8;
        name = $sformatf("%s of %0.1f ns in the %s, bit %0d, from %0.3f ns before an edge",
                         kind_name(kind), real'(WIDTHS_PS[w]) / 1000.0, byte_name, bit_index,
                         real'(lead_ps) / 1000.0);
        trial(kind, byte_index, bit_index, lead_ps, WIDTHS_PS[w], outcome);

        if (WIDTHS_PS[w] <= SUPPRESSED_PS && outcome.len() != 0) begin
          fail($sformatf("%s passed%s", name, outcome));
        end else if (WIDTHS_PS[w] > PASSING_PS && outcome.len() == 0) begin
          fail($sformatf("%s was not seen", name));
        end
        if (outcome.len() == 0) suppressed++;
        else passed++;
      end
    end
    $display("%ss in the %s: %0d suppressed, %0d seen", kind_name(kind), byte_name, suppressed,
             passed);
  endtask

  // Sequence
  initial begin
    failures = 0;
    scl_spike = 1'b0;
    sda_spike = 1'b0;

    // An edge on the reset clears the random initial state before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    u_master.set_fast_plus_mode();
    u_master.set_cycles('{SCL_CYCLES, SCL_CYCLES, 0, 0});

    for (int kind = SCL_LOW_PULSE; kind <= SDA_PULSE; kind++) begin
      sweep(spike_kind_e'(kind), ADDRESS_BYTE);
      sweep(spike_kind_e'(kind), DATA_BYTE);
    end

    if (failures != 0) $fatal(1, "bae_i2c_spike_tb: %0d failures", failures);
    $display("PASS bae_i2c_spike_tb");
    $finish;
  end

endmodule
