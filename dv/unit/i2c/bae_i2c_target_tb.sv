// Unit testbench of the I2C target
module bae_i2c_target_tb;
  import bae_pkg::*;

  localparam int unsigned HALF_PERIOD_PS = 7812;
  localparam logic [6:0] TARGET_ADDRESS = 7'h2C;
  localparam int unsigned STICKY_BITS = 5;
  localparam int unsigned REGISTER_BLOCK = 'h40;

  // Status register bits and item formats, as the specification gives them
  localparam int unsigned STATUS_ACTIVE_BANK = 0;
  localparam int unsigned STATUS_SWAP_PENDING = 1;
  localparam int unsigned STATUS_SEQ_RUN = 2;
  localparam int unsigned STATUS_FCMD_LOCKED = 3;
  localparam int unsigned CALIB_BITS = 3;
  localparam int unsigned WEIGHT_BITS = 6;
  localparam int unsigned SHIFT_BITS = 5;

  // Commit and fetch happen this many cycles after SCL falls at the pin
  localparam longint PIN_TO_FILTER = 7;

  import "DPI-C" function int bae_header_value(input string name);
  import "DPI-C" function int bae_header_lane(
    input int lane,
    input int offset
  );
  import "DPI-C" function int bae_header_conv(
    input int filter,
    input int ky,
    input int kx
  );
  import "DPI-C" function int bae_header_dense(
    input int latent,
    input int output_index
  );

  // Clock, resets and the device under test
  logic                  clk;
  logic                  rst_n;
  logic                  core_rst_n;
  logic                  scl;
  logic                  sda;
  logic                  sda_oe;
  bae_status_t           status;
  bae_events_t           events;
  logic            [1:0] bank_in_use;
  bae_item_write_t       item_write;
  logic                  item_read_bank;
  bae_item_addr_t        item_read_addr;
  bae_item_t             item_read_data;
  bae_config_t           config_q;
  logic                  swap_request;
  logic                  upset;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = !clk;
  end

  bae_i2c_target u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_rst_ni     (core_rst_n),
      .scl_i           (scl),
      .sda_i           (sda),
      .sda_oe_o        (sda_oe),
      .address_i       (TARGET_ADDRESS),
      .status_i        (status),
      .events_i        (events),
      .bank_in_use_i   (bank_in_use),
      .item_write_o    (item_write),
      .item_read_bank_o(item_read_bank),
      .item_read_addr_o(item_read_addr),
      .item_read_data_i(item_read_data),
      .config_o        (config_q),
      .swap_request_o  (swap_request),
      .upset_o         (upset)
  );

  bae_i2c_master #(
      .CLOCK_PERIOD_PS(2 * HALF_PERIOD_PS)
  ) u_master (
      .clk_i          (clk),
      .target_sda_oe_i(sda_oe),
      .scl_o          (scl),
      .sda_o          (sda)
  );

  // Weight store, one cycle read latency
  bae_item_t store[2][ITEMS];

  always @(posedge clk) begin
    if (item_write.valid) begin
      store[item_write.bank][int'(item_write.item)] <= item_write.data;
    end
    if (32'(item_read_addr) < ITEMS) begin
      item_read_data <= store[item_read_bank][int'(item_read_addr)];
    end else begin
      item_read_data <= '0;
    end
  end

  // Cycle count, cycle n starting at rising edge n
  longint cycle;
  int     failures;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    failures++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Register file model
  typedef struct packed {
    logic [LANES-1:0][15:0] lane_errors;
    logic [LANES-1:0][7:0]  lane_error_snapshots;
    logic [LANES-1:0][7:0]  lane_losses;
    logic [15:0]            fcmd_errors;
    logic [7:0]             fcmd_snapshot;
    logic [15:0]            upsets;
    logic [7:0]             upsets_snapshot;
    logic [STICKY_BITS-1:0] sticky;
    logic [LANES-1:0]       lane_enable;
    logic                   core_reset;
  } model_t;

  typedef enum int {
    ACTION_WRITE,
    ACTION_REFUSED,
    ACTION_FETCH
  } action_kind_e;

  // Effect expected at the filtered SCL fall numbered fall of START number start
  typedef struct {
    int unsigned  start;
    int unsigned  fall;
    longint       cycle;
    action_kind_e kind;
    logic [15:0]  address;
    logic [7:0]   data;
  } action_t;

  model_t  model;
  model_t  captures[longint];
  action_t armed[$];
  action_t scheduled[$];
  action_t previous_actions[$];
  logic    bank_shadow_valid[2][ITEMS];
  logic [7:0] bank_shadow[2][ITEMS];

  function automatic model_t model_reset();
    model_t m;
    m = '0;
    m.lane_enable = '1;
    return m;
  endfunction

  function automatic logic [15:0] saturate16(input logic [15:0] count, input logic increment);
    return (increment && count != 16'hFFFF) ? count + 16'd1 : count;
  endfunction

  function automatic logic [7:0] saturate8(input logic [7:0] count, input logic increment);
    return (increment && count != 8'hFF) ? count + 8'd1 : count;
  endfunction

  function automatic logic [15:0] lane_register(input int unsigned lane, input int unsigned offset);
    return 16'h0020 + 16'(4 * lane + offset);
  endfunction

  function automatic model_t model_step(input model_t m, input bae_events_t e,
                                        input logic core_reset, input action_t actions[$]);
    model_t n;
    logic clear_status;
    logic clear_upsets;
    logic [STICKY_BITS-1:0] clear_sticky;
    logic [STICKY_BITS-1:0] set_sticky;
    n = m;
    clear_status = core_reset;
    clear_upsets = 1'b0;
    clear_sticky = '0;
    set_sticky = {e.rephase, e.fcmd_invalid, |e.lane_loss, |e.lane_error, 1'b0};

    foreach (actions[i]) begin
      case (actions[i].kind)
        ACTION_WRITE: begin
          if (actions[i].address == 16'h0010) begin
            clear_status |= actions[i].data[1];
            clear_upsets |= actions[i].data[2];
          end
          if (actions[i].address == 16'h0012) clear_sticky = actions[i].data[STICKY_BITS-1:0];
          if (actions[i].address == 16'h0013) n.lane_enable = actions[i].data[LANES-1:0];
        end
        ACTION_REFUSED: set_sticky[0] = 1'b1;
        default: begin
          for (int l = 0; l < LANES; l++) begin
            if (actions[i].address == lane_register(l, 0)) begin
              n.lane_error_snapshots[l] = m.lane_errors[l][15:8];
            end
          end
          if (actions[i].address == 16'h0030) n.fcmd_snapshot = m.fcmd_errors[15:8];
          if (actions[i].address == 16'h0032) n.upsets_snapshot = m.upsets[15:8];
        end
      endcase
    end

    for (int l = 0; l < LANES; l++) begin
      n.lane_errors[l] = saturate16(m.lane_errors[l], e.lane_error[l]);
      n.lane_losses[l] = saturate8(m.lane_losses[l], e.lane_loss[l]);
    end
    n.fcmd_errors = saturate16(m.fcmd_errors, e.fcmd_invalid);
    n.upsets = saturate16(m.upsets, e.upset);

    if (clear_status) begin
      n.lane_errors = '0;
      n.lane_error_snapshots = '0;
      n.lane_losses = '0;
      n.fcmd_errors = '0;
      n.fcmd_snapshot = '0;
    end
    if (clear_upsets) begin
      n.upsets = '0;
      n.upsets_snapshot = '0;
    end
    n.sticky = core_reset ? '0 : (m.sticky & ~clear_sticky) | set_sticky;
    return n;
  endfunction

  // Expected read data for a register, from the model in the fetch cycle
  function automatic logic [7:0] item_expected(input int unsigned item, input logic [7:0] data);
    if (item < CHANNELS) return 8'(data[CALIB_BITS-1:0]);
    if (item >= ITEMS - 2) return 8'(data[SHIFT_BITS-1:0]);
    return {{(8 - WEIGHT_BITS) {data[WEIGHT_BITS-1]}}, data[WEIGHT_BITS-1:0]};
  endfunction

  function automatic logic [7:0] register_expected(input logic [15:0] address, input model_t m);
    logic [7:0] value;
    value = 8'h00;
    case (address)
      16'h0000: value = 8'hBA;
      16'h0001: value = 8'h10;
      16'h0002: value = 8'(LANES);
      16'h0003: value = 8'(LATENTS);
      16'h0011: begin
        value[STATUS_ACTIVE_BANK]  = status.active_bank;
        value[STATUS_SWAP_PENDING] = status.swap_pending;
        value[STATUS_SEQ_RUN]      = status.seq_run;
        value[STATUS_FCMD_LOCKED]  = status.fcmd_locked;
      end
      16'h0012: value = m.core_reset ? 8'h00 : 8'(m.sticky);
      16'h0013: value = 8'(m.lane_enable);
      16'h0014: value = 8'(status.lane_locked);
      16'h0015: value = 8'(status.lane_deskew);
      16'h0030: value = m.core_reset ? 8'h00 : m.fcmd_errors[7:0];
      16'h0031: value = m.fcmd_snapshot;
      16'h0032: value = m.upsets[7:0];
      16'h0033: value = m.upsets_snapshot;
      default:  ;
    endcase

    for (int l = 0; l < LANES; l++) begin
      if (address == lane_register(l, 0)) value = m.core_reset ? 8'h00 : m.lane_errors[l][7:0];
      if (address == lane_register(l, 1)) value = m.lane_error_snapshots[l];
      if (address == lane_register(l, 2)) value = m.core_reset ? 8'h00 : m.lane_losses[l];
    end

    if (address[15:12] inside {4'h1, 4'h2} && 32'(address[11:0]) < ITEMS) begin
      value = item_expected(32'(address[11:0]), bank_shadow[address[13]][int'(address[11:0])]);
    end
    return value;
  endfunction

  // Bench drive of bank_in_use and events
  typedef enum int {
    IN_USE_NONE,
    IN_USE_ALWAYS,
    IN_USE_AT_COMMIT,
    IN_USE_EXCEPT_COMMIT
  } in_use_mode_e;

  in_use_mode_e       in_use_mode;
  logic         [1:0] in_use_banks;
  longint             commit_cycle;
  int unsigned        event_rate;
  logic               rephase_at_commit;

  function automatic logic chance(input int unsigned per_thousand);
    return ($urandom % 1000) < per_thousand;
  endfunction

  always @(posedge clk) begin
    logic at_commit;
    bae_events_t next_events;
    at_commit = (cycle + 1 == commit_cycle);

    case (in_use_mode)
      IN_USE_ALWAYS: bank_in_use <= in_use_banks;
      IN_USE_AT_COMMIT: bank_in_use <= at_commit ? in_use_banks : 2'b00;
      IN_USE_EXCEPT_COMMIT: bank_in_use <= at_commit ? 2'b00 : in_use_banks;
      default: bank_in_use <= 2'b00;
    endcase

    next_events = '0;
    for (int l = 0; l < LANES; l++) begin
      next_events.lane_error[l] = chance(event_rate);
      next_events.lane_loss[l]  = chance(event_rate);
    end
    next_events.fcmd_invalid = chance(event_rate);
    next_events.upset        = chance(event_rate);
    next_events.rephase      = chance(event_rate / 8) || (rephase_at_commit && at_commit);
    events <= next_events;
  end

  // Pin monitor and model, evaluated in the middle of every cycle
  int unsigned fall_count;
  int unsigned start_seen;
  logic        scl_previous;
  logic        rst_previous;
  logic        core_reset_previous;
  bae_events_t events_previous;
  longint      capture_cycle       [$];
  longint      capture_key         [$];
  int unsigned dut_starts;
  int unsigned dut_stops;
  int unsigned upset_cycles;

  function automatic longint key(input int unsigned start, input int unsigned fall);
    return {32'(start), 32'(fall)};
  endfunction

  function automatic void monitor_cycle();
    action_t current[$];
    logic    expect_swap;
    logic    expect_write;
    bae_item_write_t expected_write;

    // Register state in this cycle
    if (!rst_n || !rst_previous) begin
      model = model_reset();
    end else begin
      model = model_step(model, events_previous, core_reset_previous, previous_actions);
    end
    model.core_reset = !core_rst_n;

    // Falls of SCL at the pin, counted from the last START on the bus
    if (u_master.starts != start_seen) begin
      start_seen = u_master.starts;
      fall_count = 0;
    end
    if (!scl && scl_previous) begin
      fall_count++;
      capture_cycle.push_back(cycle + PIN_TO_FILTER);
      capture_key.push_back(key(start_seen, fall_count));
      if (fall_count % 9 == 0) begin
        commit_cycle = cycle + PIN_TO_FILTER;
      end
      for (int i = armed.size() - 1; i >= 0; i--) begin
        if (armed[i].start == start_seen && armed[i].fall == fall_count) begin
          armed[i].cycle = cycle + PIN_TO_FILTER;
          scheduled.push_back(armed[i]);
          armed.delete(i);
        end
      end
    end
    scl_previous = scl;

    // Effects due in this cycle
    current = {};
    for (int i = scheduled.size() - 1; i >= 0; i--) begin
      if (scheduled[i].cycle == cycle) begin
        current.push_back(scheduled[i]);
        scheduled.delete(i);
      end
    end

    expect_swap = 1'b0;
    expect_write = 1'b0;
    expected_write = '0;
    foreach (current[i]) begin
      if (current[i].kind == ACTION_WRITE && current[i].address == 16'h0010) begin
        expect_swap = current[i].data[0];
      end
      if (current[i].kind == ACTION_WRITE && current[i].address[15:12] inside {4'h1, 4'h2} &&
          32'(current[i].address[11:0]) < ITEMS) begin
        expect_write = 1'b1;
        expected_write.valid = 1'b1;
        expected_write.bank = current[i].address[13];
        expected_write.item = current[i].address[11:0];
        expected_write.data =
            bae_item_t'(item_expected(32'(current[i].address[11:0]), current[i].data));
      end
    end

    if (rst_n && rst_previous) begin
      if (swap_request !== expect_swap)
        fail($sformatf("swap request %b, expected %b", swap_request, expect_swap));
      if (item_write.valid !== expect_write) begin
        fail($sformatf("item write valid %b, expected %b", item_write.valid, expect_write));
      end else if (expect_write && item_write !== expected_write) begin
        fail($sformatf("item write %h, expected %h", item_write, expected_write));
      end
      if (config_q.lane_enable !== model.lane_enable) begin
        fail($sformatf("lane enable %b, expected %b", config_q.lane_enable, model.lane_enable));
      end
    end

    // Model in every fetch cycle
    while (capture_cycle.size() > 0 && capture_cycle[0] <= cycle) begin
      if (capture_cycle[0] == cycle) captures[capture_key[0]] = model;
      void'(capture_cycle.pop_front());
      void'(capture_key.pop_front());
    end

    // Bus checks
    if (!rst_n && sda_oe) fail("SDA driven in reset");
    if (upset) upset_cycles++;
    if (u_dut.u_bus.start) dut_starts++;
    if (u_dut.u_bus.stop) dut_stops++;

    previous_actions = current;
    events_previous = events;
    core_reset_previous = !core_rst_n;
    rst_previous = rst_n;
    if (!rst_n) begin
      armed = {};
      scheduled = {};
      previous_actions = {};
    end
  endfunction

  // A random initial clock level can make an edge at time 0, before any setup
  always @(negedge clk) begin
    if ($time > 0) monitor_cycle();
  end

  // Transfers with their expected effects
  function automatic logic item_address(input logic [15:0] address, output int unsigned bank);
    bank = (address[15:12] == 4'h2) ? 1 : 0;
    return address[15:12] inside {4'h1, 4'h2} && 32'(address[11:0]) < ITEMS;
  endfunction

  function automatic logic refused_at_commit(input logic [15:0] address);
    int unsigned bank;
    if (!item_address(address, bank)) return 1'b0;
    return in_use_banks[bank] && in_use_mode inside {IN_USE_ALWAYS, IN_USE_AT_COMMIT};
  endfunction

  task automatic write_checked(input logic [15:0] address, input logic [7:0] data[$],
                               output logic acks[$]);
    int unsigned start;
    int unsigned bank;
    logic        expected[$];
    start = u_master.starts + 1;
    expected = {1'b1, 1'b1, 1'b1};

    foreach (data[j]) begin
      logic    [15:0] target;
      action_t        action;
      target = address + 16'(j);
      action.start = start;
      action.fall = 36 + 9 * j;
      action.cycle = 0;
      action.address = target;
      action.data = data[j];
      action.kind = refused_at_commit(target) ? ACTION_REFUSED : ACTION_WRITE;
      armed.push_back(action);
      expected.push_back(action.kind == ACTION_WRITE);
      if (action.kind == ACTION_REFUSED) break;
      if (item_address(target, bank)) begin
        bank_shadow[bank][int'(target[11:0])] = data[j];
      end
    end

    u_master.write_registers(TARGET_ADDRESS, address, data, acks);
    if (acks != expected)
      fail($sformatf("write %h: acks %p, expected %p", address, acks, expected));
  endtask

  task automatic read_checked(input logic [15:0] address, input int unsigned count,
                              output logic [7:0] data[$]);
    int unsigned start;
    logic        acks  [$];
    start = u_master.starts + 2;
    for (int unsigned j = 0; j < count; j++) begin
      action_t action;
      action.start = start;
      action.fall = 10 + 9 * j;
      action.cycle = 0;
      action.kind = ACTION_FETCH;
      action.address = address + 16'(j);
      action.data = '0;
      armed.push_back(action);
    end

    u_master.read_registers(TARGET_ADDRESS, address, count, data, acks);
    if (acks != '{1'b1, 1'b1, 1'b1, 1'b1}) fail($sformatf("read %h: acks %p", address, acks));
    repeat (4) @(posedge clk);

    foreach (data[j]) begin
      logic [7:0] expected;
      expected = register_expected(address + 16'(j), captures[key(start, 10+9*j)]);
      if (data[j] !== expected) begin
        fail($sformatf("read %h: %h, expected %h", address + 16'(j), data[j], expected));
      end
    end
  endtask

  // Every bus transfer runs in this one process, which keeps the master's
  // tasks and the checks from being compiled once per call site
  typedef enum int {
    REQUEST_WRITE,
    REQUEST_READ,
    REQUEST_RAW_WRITE,
    REQUEST_RAW_READ_CURRENT
  } request_kind_e;

  request_kind_e        request_kind;
  logic                 request_pending;
  logic          [ 6:0] request_device;
  logic          [15:0] request_register;
  int unsigned          request_count;
  logic          [ 7:0] request_data     [$];
  logic                 request_acks     [$];

  initial begin
    request_pending = 1'b0;
    forever begin
      logic ack;
      wait (request_pending);
      case (request_kind)
        REQUEST_WRITE: write_checked(request_register, request_data, request_acks);
        REQUEST_READ:  read_checked(request_register, request_count, request_data);
        REQUEST_RAW_WRITE: begin
          u_master.write_registers(request_device, request_register, request_data, request_acks);
        end
        default: begin
          u_master.read_current(request_device, request_count, request_data, ack);
          request_acks = {ack};
        end
      endcase
      request_pending = 1'b0;
    end
  end

  task automatic bus_transfer(input request_kind_e kind, input logic [6:0] device,
                              input logic [15:0] register, input int unsigned count,
                              inout logic [7:0] data[$], output logic acks[$]);
    request_kind = kind;
    request_device = device;
    request_register = register;
    request_count = count;
    request_data = data;
    request_pending = 1'b1;
    wait (!request_pending);
    data = request_data;
    acks = request_acks;
  endtask

  task automatic write_bytes(input logic [15:0] address, input logic [7:0] data[$],
                             output logic acks[$]);
    logic [7:0] bytes[$];
    bytes = data;
    bus_transfer(REQUEST_WRITE, TARGET_ADDRESS, address, 0, bytes, acks);
  endtask

  task automatic read_bytes(input logic [15:0] address, input int unsigned count,
                            output logic [7:0] data[$]);
    logic acks[$];
    data = {};
    bus_transfer(REQUEST_READ, TARGET_ADDRESS, address, count, data, acks);
  endtask

  // Conditions seen by the target match the ones generated
  int unsigned starts_base;
  int unsigned stops_base;

  task automatic check_conditions(input string name);
    if (dut_starts != u_master.starts - starts_base || dut_stops != u_master.stops - stops_base)
    begin
      fail($sformatf(
           "%s: target saw %0d START and %0d STOP, master made %0d and %0d",
           name,
           dut_starts,
           dut_stops,
           u_master.starts - starts_base,
           u_master.stops - stops_base
           ));
    end
    if (u_master.errors != 0) fail($sformatf("%s: %0d bus faults", name, u_master.errors));
  endtask

  function automatic void rebase_conditions();
    starts_base = u_master.starts;
    stops_base  = u_master.stops;
    dut_starts  = 0;
    dut_stops   = 0;
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    core_rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    core_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    foreach (bank_shadow[b, n]) bank_shadow[b][n] = 8'h00;
    foreach (store[b, n]) store[b][n] = '0;
    rebase_conditions();
  endtask

  // Random item writes to bank 1 and readback
  task automatic item_round_trip(input string name, input int unsigned count);
    logic [ 7:0] data    [$];
    logic [ 7:0] read    [$];
    logic        acks    [$];
    logic [15:0] address;
    address = 16'h2000 + 16'($urandom % (ITEMS - count));
    data = {};
    for (int unsigned j = 0; j < count; j++) data.push_back(8'($urandom));
    data[0] = 8'h55;
    if (count > 1) data[1] = 8'hAA;
    write_bytes(address, data, acks);
    read_bytes(address, count, read);
    check_conditions(name);
  endtask

  // Cases
  // The clocked-on-change copies take their reset value only from the falling
  // edge of rst_ni, so every register is read right after the first reset.
  task automatic case_reset_values();
    logic [7:0] data[$];
    if (u_dut.u_regs.u_regs.g_copy[0].u_copy.q_q !== u_dut.u_regs.regs_q ||
        u_dut.u_regs.u_regs.g_copy[1].u_copy.q_q !== u_dut.u_regs.regs_q ||
        u_dut.u_regs.u_regs.g_copy[2].u_copy.q_q !== u_dut.u_regs.regs_q ||
        u_dut.u_bus.u_line_state.g_copy[0].u_copy.q_q !== u_dut.u_bus.line_q ||
        u_dut.u_bus.u_line_state.g_copy[1].u_copy.q_q !== u_dut.u_bus.line_q ||
        u_dut.u_bus.u_line_state.g_copy[2].u_copy.q_q !== u_dut.u_bus.line_q ||
        u_dut.u_bus.u_byte_state.g_copy[0].u_copy.q_q !== u_dut.u_bus.state_q ||
        u_dut.u_bus.u_byte_state.g_copy[1].u_copy.q_q !== u_dut.u_bus.state_q ||
        u_dut.u_bus.u_byte_state.g_copy[2].u_copy.q_q !== u_dut.u_bus.state_q) begin
      fail("copies differ from the vote after reset");
    end
    if (upset_cycles != 0) fail($sformatf("%0d upset cycles out of reset", upset_cycles));

    read_bytes(16'h0000, REGISTER_BLOCK, data);
    if (data[REG_UPSETS] !== 8'h00 || data[REG_UPSETS+1] !== 8'h00) begin
      fail($sformatf("UPSETS %h%h after reset", data[REG_UPSETS+1], data[REG_UPSETS]));
    end
    if (data[REG_LANE_ENABLE] !== 8'((1 << LANES) - 1)) begin
      fail($sformatf("LANE_ENABLE %h after reset", data[REG_LANE_ENABLE]));
    end
    check_conditions("reset values");
  endtask

  task automatic case_reset_quiet();
    logic [7:0] data[$];
    logic       acks[$];
    rst_n <= 1'b0;
    core_rst_n <= 1'b0;
    data = '{8'h00};
    bus_transfer(REQUEST_RAW_WRITE, TARGET_ADDRESS, 16'h0013, 0, data, acks);
    if (acks != '{1'b0}) fail($sformatf("write in reset acknowledged: %p", acks));
    bus_transfer(REQUEST_RAW_READ_CURRENT, TARGET_ADDRESS, 16'h0000, 1, data, acks);
    if (acks != '{1'b0}) fail("read in reset acknowledged");

    // START in the first cycle out of reset: SDA falls at the same edge
    @(posedge clk);
    rebase_conditions();
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
        core_rst_n <= 1'b1;
      end
    join_none
    read_bytes(16'h0013, 1, data);
    check_conditions("access after reset");
  endtask

  task automatic case_all_registers();
    logic [7:0] data[$];
    status.lane_locked  = LANES'($urandom);
    status.lane_deskew  = LANES'($urandom);
    status.seq_run      = 1'b1;
    status.fcmd_locked  = 1'b1;
    status.active_bank  = 1'b1;
    status.swap_pending = 1'b0;
    read_bytes(16'h0000, 64, data);
    status.swap_pending = 1'b1;
    status.seq_run      = 1'b0;
    read_bytes(16'h0011, 1, data);
    read_bytes(16'h1000 + 16'(ITEMS) - 2, 4, data);
    read_bytes(16'h2000 + 16'(ITEMS) - 2, 4, data);
    read_bytes(16'h3000, 2, data);
    read_bytes(16'hFFFE, 4, data);
    check_conditions("all registers");
  endtask

  // Every address of the register block written in one transfer, read-only
  // and unmapped ones included, then read back. CONTROL gets 0, so that no
  // swap or clear is requested.
  task automatic case_every_register();
    logic [7:0] data[$];
    logic       acks[$];
    data = {};
    for (int unsigned a = 0; a < REGISTER_BLOCK; a++) begin
      data.push_back((a == 32'(REG_CONTROL)) ? 8'h00 : 8'($urandom));
    end
    write_bytes(16'h0000, data, acks);
    read_bytes(16'h0000, REGISTER_BLOCK, data);
    write_bytes(16'h0013, '{8'hFF}, acks);
    check_conditions("every register");
  endtask

  task automatic case_lane_enable();
    logic [7:0] data[$];
    logic       acks[$];
    write_bytes(16'h0013, '{8'h00}, acks);
    read_bytes(16'h0013, 1, data);
    write_bytes(16'h0013, '{8'hFF}, acks);
    read_bytes(16'h0013, 1, data);
    write_bytes(16'h0000, '{8'h12, 8'h34}, acks);
    write_bytes(16'h0014, '{8'hFF, 8'hFF}, acks);
    read_bytes(16'h0000, 1, data);
    check_conditions("lane enable");
  endtask

  task automatic case_modes();
    u_master.set_standard_mode();
    item_round_trip("standard mode", 3);
    u_master.set_fast_mode();
    item_round_trip("fast mode", 4);
    u_master.set_fast_plus_mode();
    item_round_trip("fast-mode plus", 8);
  endtask

  // Zero data hold with the lines skewed either way at the pins
  task automatic case_skew();
    for (int skew = -3; skew <= 3; skew++) begin
      u_master.set_fast_plus_mode();
      u_master.data_delay = 0;
      u_master.scl_skew   = (skew < 0) ? -skew : 0;
      u_master.sda_skew   = (skew > 0) ? skew : 0;
      item_round_trip($sformatf("zero hold, skew %0d", skew), 4);
    end
  endtask

  // Data changes shortly before SCL rises, which must not look like START or
  // STOP on the delayed SDA
  task automatic case_late_data();
    for (int lead = 1; lead <= 4; lead++) begin
      u_master.set_fast_plus_mode();
      u_master.data_delay = u_master.scl_low - lead;
      item_round_trip($sformatf("data %0d cycles before SCL rise", lead), 4);
    end
    for (int skew = -3; skew <= 3; skew++) begin
      u_master.set_fast_plus_mode();
      u_master.data_delay = u_master.scl_low - 4;
      u_master.scl_skew   = (skew < 0) ? -skew : 0;
      u_master.sda_skew   = (skew > 0) ? skew : 0;
      if (skew <= 2) item_round_trip($sformatf("data 4 cycles early, skew %0d", skew), 4);
    end
    u_master.set_fast_plus_mode();
  endtask

  // Minimum START and STOP setup and hold, narrowed further by skew
  task automatic case_start_stop();
    for (int skew = -3; skew <= 3; skew++) begin
      u_master.set_fast_plus_mode();
      u_master.scl_skew = (skew < 0) ? -skew : 0;
      u_master.sda_skew = (skew > 0) ? skew : 0;
      item_round_trip($sformatf("minimum START and STOP, skew %0d", skew), 1);
    end
    u_master.set_fast_plus_mode();
  endtask

  task automatic case_window_end();
    logic [7:0] data[$];
    logic       acks[$];
    write_bytes(16'h1000 + 16'(ITEMS) - 2, '{8'hE1, 8'h9F, 8'h77, 8'h66}, acks);
    read_bytes(16'h1000 + 16'(ITEMS) - 3, 6, data);
    write_bytes(16'h1FFE, '{8'h11, 8'h22, 8'h3D, 8'hC4}, acks);
    read_bytes(16'h1FFE, 4, data);
    write_bytes(16'h1000 + 16'(CHANNELS) - 1, '{8'hFF, 8'hFF}, acks);
    read_bytes(16'h1000 + 16'(CHANNELS) - 1, 2, data);
    check_conditions("window end");
  endtask

  task automatic case_snapshot();
    logic [7:0] data[$];
    event_rate = 700;
    repeat (2000) @(posedge clk);
    read_bytes(16'h0020, 1, data);
    repeat (2000) @(posedge clk);
    read_bytes(16'h0021, 1, data);
    read_bytes(16'h0030, 4, data);
    read_bytes(16'h0031, 1, data);
    read_bytes(16'h0020, 4 * LANES, data);
    event_rate = 0;
    check_conditions("snapshot");
  endtask

  task automatic case_saturation();
    logic [7:0] data[$];
    logic       acks[$];
    event_rate = 1000;
    repeat (66000) @(posedge clk);
    read_bytes(16'h0020, 4 * LANES, data);
    read_bytes(16'h0030, 4, data);

    // Clears meet increments in every cycle
    write_bytes(16'h0010, '{8'h02}, acks);
    read_bytes(16'h0020, 4 * LANES, data);
    read_bytes(16'h0030, 4, data);
    write_bytes(16'h0010, '{8'h04}, acks);
    read_bytes(16'h0030, 4, data);
    write_bytes(16'h0010, '{8'h06}, acks);
    event_rate = 0;
    read_bytes(16'h0030, 4, data);
    read_bytes(16'h0010, 3, data);
    check_conditions("saturation");
  endtask

  task automatic case_refused();
    logic [7:0] data[$];
    logic       acks[$];
    write_bytes(16'h1005, '{8'h15, 8'h16}, acks);
    write_bytes(16'h2005, '{8'h25, 8'h26}, acks);

    in_use_mode  = IN_USE_ALWAYS;
    in_use_banks = 2'b01;
    write_bytes(16'h1004, '{8'h31, 8'h32, 8'h33}, acks);
    write_bytes(16'h2005, '{8'h35}, acks);
    read_bytes(16'h0012, 1, data);

    // Only the commit cycle counts
    in_use_mode  = IN_USE_AT_COMMIT;
    in_use_banks = 2'b10;
    write_bytes(16'h2005, '{8'h3A}, acks);
    write_bytes(16'h1005, '{8'h3B}, acks);
    in_use_mode  = IN_USE_EXCEPT_COMMIT;
    in_use_banks = 2'b11;
    write_bytes(16'h2006, '{8'h0C, 8'h0D}, acks);
    write_bytes(16'h0013, '{8'h01}, acks);

    // Bank in use does not affect other registers or unmapped window bytes
    in_use_mode = IN_USE_ALWAYS;
    write_bytes(16'h0013, '{8'hFF}, acks);
    write_bytes(16'h1000 + 16'(ITEMS), '{8'h01}, acks);
    in_use_mode  = IN_USE_NONE;
    in_use_banks = 2'b00;
    read_bytes(16'h1003, 4, data);
    read_bytes(16'h2004, 4, data);
    read_bytes(16'h0012, 1, data);
    write_bytes(16'h0012, '{8'h01}, acks);
    read_bytes(16'h0012, 1, data);
    check_conditions("refused writes");
  endtask

  task automatic case_sticky();
    logic [7:0] data[$];
    logic       acks[$];
    event_rate = 50;
    repeat (500) @(posedge clk);
    event_rate = 0;
    repeat (4) @(posedge clk);
    read_bytes(16'h0012, 1, data);
    write_bytes(16'h0012, '{8'h1F}, acks);
    read_bytes(16'h0012, 1, data);

    // Set and clear in one cycle leaves the flag set
    rephase_at_commit = 1'b1;
    write_bytes(16'h0012, '{8'h10}, acks);
    rephase_at_commit = 1'b0;
    read_bytes(16'h0012, 1, data);
    if (data[0][STICKY_REPHASE] !== 1'b1) fail("re-phase flag cleared by a set in its clear cycle");
    write_bytes(16'h0012, '{8'h10}, acks);
    read_bytes(16'h0012, 1, data);
    check_conditions("sticky");
  endtask

  task automatic case_wrong_address();
    logic [7:0] data  [$];
    logic       acks  [$];
    logic [6:0] other;
    for (int i = 0; i < 8; i++) begin
      other = (i == 7) ? 7'h00 : TARGET_ADDRESS ^ (7'h01 << i);
      data  = '{8'h00};
      bus_transfer(REQUEST_RAW_WRITE, other, 16'h0013, 0, data, acks);
      if (acks != '{1'b0}) fail($sformatf("address %h acknowledged", other));
      bus_transfer(REQUEST_RAW_READ_CURRENT, other, 16'h0000, 1, data, acks);
      if (acks != '{1'b0}) fail($sformatf("read address %h acknowledged", other));
    end
    read_bytes(16'h0013, 1, data);
    check_conditions("wrong address");
  endtask

  task automatic case_fast_reset();
    logic [7:0] data[$];
    logic       acks[$];
    write_bytes(16'h0013, '{8'h00}, acks);
    event_rate = 300;
    repeat (3000) @(posedge clk);
    read_bytes(16'h0020, 1, data);
    read_bytes(16'h0030, 4, data);

    // A read during the fast reset, with the reset starting mid-transfer
    fork
      read_bytes(16'h0020, 4 * LANES + 4, data);
      begin
        repeat (700) @(posedge clk);
        core_rst_n <= 1'b0;
        repeat (16) @(posedge clk);
        core_rst_n <= 1'b1;
        repeat (1300) @(posedge clk);
        core_rst_n <= 1'b0;
        repeat (1500) @(posedge clk);
        core_rst_n <= 1'b1;
      end
    join
    event_rate = 0;
    read_bytes(16'h0012, 2, data);
    read_bytes(16'h0021, 1, data);
    read_bytes(16'h0033, 1, data);
    write_bytes(16'h0013, '{8'hFF}, acks);
    check_conditions("fast reset");
  endtask

  task automatic case_reset_mid_transfer();
    logic [7:0] data[$];
    logic       acks[$];
    write_bytes(16'h0013, '{8'h00}, acks);
    data = '{8'h01, 8'h02, 8'h03};
    fork
      bus_transfer(REQUEST_RAW_WRITE, TARGET_ADDRESS, 16'h2010, 0, data, acks);
      begin
        repeat (600) @(posedge clk);
        rst_n <= 1'b0;
        core_rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        core_rst_n <= 1'b1;
      end
    join
    if (acks.size() == 0 || acks[acks.size()-1] !== 1'b0) begin
      fail($sformatf("write through reset fully acknowledged: %p", acks));
    end
    foreach (bank_shadow[b, n]) bank_shadow[b][n] = 8'h00;
    foreach (store[b, n]) store[b][n] = '0;
    rebase_conditions();
    read_bytes(16'h2010, 3, data);
    read_bytes(16'h0013, 1, data);
    check_conditions("reset mid-transfer");
  endtask

  // One flipped copy in each TMR group, in the middle of transfers. Each flip
  // is reported for the one cycle before it is overwritten.
  localparam int unsigned REGS_TOP = $bits(u_dut.u_regs.regs_q) - 1;

  task automatic case_upsets();
    logic [7:0] data[$];
    logic       acks[$];
    upset_cycles = 0;
    fork
      begin
        write_bytes(16'h2100, '{8'h0F, 8'h10, 8'h11}, acks);
        read_bytes(16'h2100, 3, data);
        read_bytes(16'h0013, 1, data);
      end
      begin
        repeat (300) @(posedge clk);
        #1
        u_dut.u_bus.u_line_state.g_copy[0].u_copy.q_q[0] =
            !u_dut.u_bus.u_line_state.g_copy[0].u_copy.q_q[0];
        repeat (900) @(posedge clk);
        #1
        u_dut.u_bus.u_byte_state.g_copy[1].u_copy.q_q[3] =
            !u_dut.u_bus.u_byte_state.g_copy[1].u_copy.q_q[3];
        repeat (2000) @(posedge clk);
        #1
        u_dut.u_regs.u_regs.g_copy[2].u_copy.q_q[REGS_TOP] =
            !u_dut.u_regs.u_regs.g_copy[2].u_copy.q_q[REGS_TOP];
      end
    join
    if (upset_cycles != 3) fail($sformatf("%0d upset cycles for 3 flips", upset_cycles));
    check_conditions("upsets");
  endtask

  // Every copy of the byte state set to an unused phase in the address byte,
  // as two upsets in one group would leave it. The target must let the byte
  // go unacknowledged and answer the next transfer normally. The bus's own
  // assertions hold that the phase is always legal, so they are off until
  // the transfer has ended.
  localparam int unsigned PHASE_TOP = $bits(u_dut.u_bus.state_q) - 1;
  localparam logic [2:0] UNUSED_PHASE = 3'b110;

  task automatic case_illegal_phase();
    logic [7:0] data[$];
    logic       acks[$];
    u_master.set_fast_plus_mode();
    rebase_conditions();
    data = '{8'h01, 8'h02};
    fork
      bus_transfer(REQUEST_RAW_WRITE, TARGET_ADDRESS, 16'h2020, 0, data, acks);
      begin
        repeat (200) @(posedge clk);
        #1 $assertoff(0, u_dut.u_bus);
        u_dut.u_bus.u_byte_state.g_copy[0].u_copy.q_q[PHASE_TOP-:3] = UNUSED_PHASE;
        u_dut.u_bus.u_byte_state.g_copy[1].u_copy.q_q[PHASE_TOP-:3] = UNUSED_PHASE;
        u_dut.u_bus.u_byte_state.g_copy[2].u_copy.q_q[PHASE_TOP-:3] = UNUSED_PHASE;
      end
    join
    $asserton(0, u_dut.u_bus);
    if (acks.size() != 1 || acks[0] !== 1'b0) begin
      fail($sformatf("address byte in an unused phase acknowledged: %p", acks));
    end
    read_bytes(16'h2020, 2, data);
    check_conditions("unused phase");
  endtask

  // Register header against the package
  function automatic void check_header_value(input string name, input int unsigned value);
    int header;
    header = bae_header_value(name);
    if (header != int'(value))
      fail($sformatf("bae_regs.h %s = %0d, package %0d", name, header, value));
  endfunction

  function automatic void case_header();
    check_header_value("REG_ID", 32'(REG_ID));
    check_header_value("REG_VERSION", 32'(REG_VERSION));
    check_header_value("REG_BUILD_LANES", 32'(REG_BUILD_LANES));
    check_header_value("REG_BUILD_LATENTS", 32'(REG_BUILD_LATENTS));
    check_header_value("REG_CONTROL", 32'(REG_CONTROL));
    check_header_value("REG_STATUS", 32'(REG_STATUS));
    check_header_value("REG_STICKY", 32'(REG_STICKY));
    check_header_value("REG_LANE_ENABLE", 32'(REG_LANE_ENABLE));
    check_header_value("REG_LANE_LOCK", 32'(REG_LANE_LOCK));
    check_header_value("REG_LANE_DESKEW", 32'(REG_LANE_DESKEW));
    check_header_value("REG_LANE_BASE", 32'(REG_LANE_BASE));
    check_header_value("REG_LANE_STRIDE", 32'(REG_LANE_STRIDE));
    check_header_value("REG_FCMD_ERRORS_LO", 32'(REG_FCMD_ERRORS));
    check_header_value("REG_FCMD_ERRORS_HI", 32'(REG_FCMD_ERRORS + 1));
    check_header_value("REG_UPSETS_LO", 32'(REG_UPSETS));
    check_header_value("REG_UPSETS_HI", 32'(REG_UPSETS + 1));
    check_header_value("REG_BANK0_BASE", 32'(REG_BANK0_BASE));
    check_header_value("REG_BANK1_BASE", 32'(REG_BANK1_BASE));
    check_header_value("ID_VALUE", 32'(ID_VALUE));
    check_header_value("VERSION_VALUE", 32'(VERSION_VALUE));
    check_header_value("CONTROL_SWAP_BIT", 32'(CONTROL_SWAP));
    check_header_value("CONTROL_CLEAR_COUNTERS_BIT", 32'(CONTROL_CLEAR_COUNTERS));
    check_header_value("CONTROL_CLEAR_UPSETS_BIT", 32'(CONTROL_CLEAR_UPSETS));
    check_header_value("STATUS_ACTIVE_BANK_BIT", 32'(STATUS_ACTIVE_BANK));
    check_header_value("STATUS_SWAP_PENDING_BIT", 32'(STATUS_SWAP_PENDING));
    check_header_value("STATUS_SEQ_RUN_BIT", 32'(STATUS_SEQ_RUN));
    check_header_value("STATUS_FCMD_LOCKED_BIT", 32'(STATUS_FCMD_LOCKED));
    check_header_value("STICKY_WRITE_REFUSED_BIT", 32'(STICKY_WRITE_REFUSED));
    check_header_value("STICKY_LANE_ERROR_BIT", 32'(STICKY_LANE_ERROR));
    check_header_value("STICKY_LANE_LOSS_BIT", 32'(STICKY_LANE_LOSS));
    check_header_value("STICKY_FCMD_INVALID_BIT", 32'(STICKY_FCMD_INVALID));
    check_header_value("STICKY_REPHASE_BIT", 32'(STICKY_REPHASE));
    check_header_value("LANES", 32'(LANES));
    check_header_value("CHANNELS", 32'(CHANNELS));
    check_header_value("FILTERS", 32'(FILTERS));
    check_header_value("LATENTS", 32'(LATENTS));
    check_header_value("CONV_OUTPUTS", 32'(CONV_OUTPUTS));
    check_header_value("ITEM_CONV_BASE", 32'(ITEM_CONV_BASE));
    check_header_value("ITEM_DENSE_BASE", 32'(ITEM_DENSE_BASE));
    check_header_value("ITEM_CONV_SHIFT", 32'(ITEM_CONV_SHIFT));
    check_header_value("ITEM_DENSE_SHIFT", 32'(ITEM_DENSE_SHIFT));
    check_header_value("ITEMS", 32'(ITEMS));
    check_header_value("CALIB_BITS", 32'(CALIB_W));
    check_header_value("WEIGHT_BITS", 32'(WEIGHT_W));
    check_header_value("SHIFT_BITS", 32'(SHIFT_W));

    for (int l = 0; l < LANES; l++) begin
      for (int offset = 0; offset < 3; offset++) begin
        if (bae_header_lane(l, offset) != int'(REG_LANE_BASE) + REG_LANE_STRIDE * l + offset) begin
          fail($sformatf("bae_regs.h lane %0d register %0d", l, offset));
        end
      end
    end
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        if (bae_header_conv(f, t / 3, t % 3) != ITEM_CONV_BASE + f * TAPS + t) begin
          fail($sformatf("bae_regs.h conv item %0d %0d", f, t));
        end
      end
    end
    for (int j = 0; j < LATENTS; j++) begin
      for (int o = 0; o < CONV_OUTPUTS; o++) begin
        if (bae_header_dense(j, o) != ITEM_DENSE_BASE + j * CONV_OUTPUTS + o) begin
          fail($sformatf("bae_regs.h dense item %0d %0d", j, o));
        end
      end
    end
  endfunction

  // Sequence
  initial begin
    failures = 0;

    // An edge on the resets clears the random initial state before the first clock
    rst_n = 1'b1;
    core_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    core_rst_n = 1'b0;

    status = '0;
    in_use_mode = IN_USE_NONE;
    in_use_banks = 2'b00;
    commit_cycle = -1;
    event_rate = 0;
    rephase_at_commit = 1'b0;
    fall_count = 0;
    upset_cycles = 0;
    start_seen = 0;
    scl_previous = 1'b1;
    rst_previous = 1'b0;
    core_reset_previous = 1'b1;
    events_previous = '0;
    model = model_reset();
    void'($urandom(12345));

    case_header();
    apply_reset();
    case_reset_values();
    case_reset_quiet();
    case_all_registers();
    case_every_register();
    case_lane_enable();
    case_modes();
    case_skew();
    case_late_data();
    case_start_stop();
    case_window_end();
    case_snapshot();
    case_saturation();
    case_refused();
    case_sticky();
    case_wrong_address();
    case_fast_reset();
    case_reset_mid_transfer();
    case_upsets();
    case_illegal_phase();

    if (armed.size() != 0 || scheduled.size() != 0) fail("expected effects never happened");
    if (failures != 0) $fatal(1, "bae_i2c_target_tb: %0d failures", failures);
    $display("PASS bae_i2c_target_tb (%0d lanes, %0d cycles)", LANES, cycle);
    $finish;
  end

endmodule
