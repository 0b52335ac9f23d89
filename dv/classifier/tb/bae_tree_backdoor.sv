// Tree store backdoor for the classifier testbench. It finds the store at
// dut.u_tree_store of the module that instantiates it. preload writes one item
// into all three copies as a bus write would store it, flip inverts one stored
// bit of one copy, and peek reads one copy. Call the tasks between clock edges.
module bae_tree_backdoor
  import bae_classifier_pkg::*;
();

  localparam int unsigned COPIES = 3;

  typedef logic [ITEMS_PER_SCRUB_SEGMENT-1:0][7:0] segment_value_t;

  segment_value_t copy_value[BANKS][SCRUB_SEGMENTS][COPIES];

  int unsigned request_bank;
  int unsigned request_segment;
  int unsigned request_index;
  bit request_toggle;
  logic [7:0] request_value;
  logic [COPIES-1:0] request_copies = '0;

  // Copy access
  // Each write waits 1 ps, because a hierarchical write in the time step of a
  // clock edge does not reach the store's voters in Verilator.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SCRUB_SEGMENTS; s++) begin : g_segment
      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        assign copy_value[b][s][c] =
            dut.u_tree_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;

        always begin
          segment_value_t value;

          wait (request_copies[c] && request_bank == b && request_segment == s);
          #1ps;
          value = dut.u_tree_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q;
          value[request_index] = request_toggle ? value[request_index] ^ request_value
                                                : request_value;
          dut.u_tree_store.u_banks.g_bank[b].g_segment[s].u_segment.g_copy[c].u_copy.item_q = value;
          request_copies[c] = 1'b0;
        end
      end
    end
  end

  function automatic logic [7:0] stored(input int unsigned item, input logic [7:0] value);
    return value & 8'((1 << item_width(item)) - 1);
  endfunction

  function automatic logic [7:0] peek(input int unsigned bank, input int unsigned item,
                                      input int unsigned copy);
    return copy_value[bank][item/ITEMS_PER_SCRUB_SEGMENT][copy][item%ITEMS_PER_SCRUB_SEGMENT];
  endfunction

  task automatic deposit(input int unsigned bank, input int unsigned item,
                         input logic [COPIES-1:0] copies, input bit toggle,
                         input logic [7:0] value);
    request_bank = bank;
    request_segment = item / ITEMS_PER_SCRUB_SEGMENT;
    request_index = item % ITEMS_PER_SCRUB_SEGMENT;
    request_toggle = toggle;
    request_value = value;
    request_copies = copies;
    wait (request_copies == '0);
  endtask

  task automatic preload(input int unsigned bank, input int unsigned item, input logic [7:0] value);
    if (bank >= BANKS || item >= BANK_ITEMS) begin
      $fatal(1, "tree backdoor: no item %0d in bank %0d", item, bank);
    end
    deposit(bank, item, '1, 1'b0, stored(item, value));
  endtask

  task automatic flip(input int unsigned bank, input int unsigned item, input int unsigned copy,
                      input int unsigned bit_index);
    int unsigned width = (item < BANK_ITEMS) ? item_width(item) : 0;

    if (bank >= BANKS || copy >= COPIES || bit_index >= width) begin
      $fatal(1, "tree backdoor: no bit %0d in item %0d copy %0d of bank %0d", bit_index, item,
             copy, bank);
    end
    deposit(bank, item, COPIES'(1) << copy, 1'b1, 8'(1) << bit_index);
  endtask

endmodule
