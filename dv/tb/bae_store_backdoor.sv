// Weight store backdoor for testbenches. Instantiate it in the bench module
// that holds the design as dut, so that it finds the store at
// dut.u_weight_store, and call its tasks between clock edges. preload writes
// one item into all three copies as a bus write would store it, and flip
// inverts one stored bit of one copy. Neither clocks the store, so a flip is
// seen exactly like an upset. Each call lands 1 ps after it is made and returns
// then, so do not call within 1 ps before a rising edge.
module bae_store_backdoor
  import bae_pkg::*;
();

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;

  bae_item_t [ITEMS_PER_SEGMENT-1:0] copy_value[BANKS][SEGMENTS][COPIES];

  int unsigned request_bank;
  int unsigned request_segment;
  int unsigned request_index;
  bit request_toggle;
  bae_item_t request_value;
  logic [COPIES-1:0] request_copies = '0;

  // Copy access
  // Every write waits 1 ps, because a hierarchical write made in the time
  // step of a clock edge does not reach the store's voters in Verilator. All
  // copies of one request are written in the same time step.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        assign copy_value[b][s][c] = dut.u_weight_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;

        always begin
          bae_item_t [ITEMS_PER_SEGMENT-1:0] value;

          wait (request_copies[c] && request_bank == b && request_segment == s);
          #1ps;
          value = dut.u_weight_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
          value[request_index] = request_toggle ? value[request_index] ^ request_value
                                                : request_value;
          dut.u_weight_store.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q = value;
          request_copies[c] = 1'b0;
        end
      end
    end
  end

  // Bits an item really stores, 0 past the last item
  function automatic int unsigned stored_bits(input int unsigned item);
    if (item >= ITEMS) return 0;
    return $countones(item_mask(bae_item_addr_t'(item), 8'hFF));
  endfunction

  function automatic bae_item_t peek(input int unsigned bank, input int unsigned item,
                                     input int unsigned copy);
    return copy_value[bank][item/ITEMS_PER_SEGMENT][copy][item%ITEMS_PER_SEGMENT];
  endfunction

  task automatic deposit(input int unsigned bank, input int unsigned item,
                         input logic [COPIES-1:0] copies, input bit toggle, input bae_item_t value);
    request_bank = bank;
    request_segment = item / ITEMS_PER_SEGMENT;
    request_index = item % ITEMS_PER_SEGMENT;
    request_toggle = toggle;
    request_value = value;
    request_copies = copies;
    wait (request_copies == '0);
  endtask

  task automatic preload(input int unsigned bank, input int unsigned item, input logic [7:0] value);
    if (bank >= BANKS || item >= ITEMS) begin
      $fatal(1, "store backdoor: no item %0d in bank %0d", item, bank);
    end

    deposit(bank, item, '1, 1'b0, item_mask(bae_item_addr_t'(item), value));
  endtask

  task automatic flip(input int unsigned bank, input int unsigned item, input int unsigned copy,
                      input int unsigned bit_index);
    if (bank >= BANKS || copy >= COPIES || bit_index >= stored_bits(item)) begin
      $fatal(1, "store backdoor: no bit %0d in item %0d copy %0d of bank %0d", bit_index, item,
             copy, bank);
    end

    deposit(bank, item, COPIES'(1) << copy, 1'b1, bae_item_t'(1) << bit_index);
  endtask

endmodule
