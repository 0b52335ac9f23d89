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
        assign copy_value[b][s][c] = dut.u_weight_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;

        always begin
          bae_item_t [ITEMS_PER_SEGMENT-1:0] value;

          wait (request_copies[c] && request_bank == b && request_segment == s);
          #1ps;
          value = dut.u_weight_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
          value[request_index] = request_toggle ? value[request_index] ^ request_value
                                                : request_value;
          dut.u_weight_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q = value;
          request_copies[c] = 1'b0;
        end
      end
    end
  end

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

  `include "bae_store_backdoor_tasks.svh"

endmodule
