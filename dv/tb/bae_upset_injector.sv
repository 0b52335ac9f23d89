// Upset injection into the protected copies of the autoencoder
module bae_upset_injector
  import bae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input int   cycle_i,
    input int   cycles_i
);

  `include "bae_upset_targets.svh"

bae_upset_pkg::upset_injector injector;

  initial begin
    upset_access access = new;

    injector = new(access, "upset injector", "upset");
    injector.item_word = "weight";
    injector.start();
  end

  // Random flips wait until both internal resets have released
  always @(negedge clk_i) begin
    bae_upset_pkg::upset_queue_t flips;

    #1ps;
    flips = injector.step(cycle_i, cycles_i, rst_ni && dut.cfg_rst_n && dut.core_rst_n);
    foreach (flips[i]) injector.made(flips[i], flip_copy(flips[i]));
  end

  // Flip from the scenario for the current cycle: upset register <name>
  // <copy> <bit> or upset weight <bank> <item> <copy> <bit>
  function automatic void request(input string words[$]);
    injector.request(cycle_i, words[1:$]);
  endfunction

  function automatic int unsigned report();
    return injector.report();
  endfunction

endmodule
