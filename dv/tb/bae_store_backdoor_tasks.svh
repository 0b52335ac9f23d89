// Item checks, preload and flip shared by the RTL and netlist weight store backdoors

// Bits an item really stores, 0 past the last item
function automatic int unsigned stored_bits(input int unsigned item);
  if (item >= ITEMS) return 0;
  return $countones(item_mask(bae_item_addr_t'(item), 8'hFF));
endfunction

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
