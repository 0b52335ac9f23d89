// Weight store backdoor for the synthesized netlist, in place of the RTL one
module bae_store_backdoor
  import bae_pkg::*;
();

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 3;

  // The netlist's copy flops, found by dv/netlist/bae_netlist.py
  `include "bae_upset_targets.svh"

  function automatic int unsigned segment_of(input int unsigned bank, input int unsigned item);
    for (int unsigned s = 0; s < SEGMENT_GROUPS; s++) begin
      int unsigned first = segment_first_item(s);

      if (segment_bank(s) == bank && item >= first && item < first + ITEMS_PER_SEGMENT) return s;
    end
    $fatal(1, "store backdoor: no segment holds item %0d of bank %0d", item, bank);
    return 0;
  endfunction

  function automatic bae_item_t peek(input int unsigned bank, input int unsigned item,
                                     input int unsigned copy);
    int unsigned segment = segment_of(bank, item);
    segment_value_t value = segment_copy(segment, copy);

    return value[item-segment_first_item(segment)];
  endfunction

  // Writes wait 1 ps to stay out of the time step of a clock edge, as in
  // the RTL backdoor
  task automatic deposit(input int unsigned bank, input int unsigned item,
                         input logic [COPIES-1:0] copies, input bit toggle, input bae_item_t value);
    int unsigned segment = segment_of(bank, item);
    int unsigned slot = item - segment_first_item(segment);
    segment_value_t segment_value;

    #1ps;
    for (int unsigned c = 0; c < COPIES; c++) begin
      if (!copies[c]) continue;
      segment_value = segment_copy(segment, c);
      segment_value[slot] = toggle ? segment_value[slot] ^ value : value;
      set_segment_copy(segment, c, segment_value);
    end
  endtask

  `include "bae_store_backdoor_tasks.svh"

endmodule
