// Upset injection into the protected copies of the classifier
module bae_classifier_upset_injector
  import bae_classifier_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input int   cycle_i,
    input int   cycles_i
);

  localparam int unsigned ITEM_BITS = 8;

  typedef logic [ITEM_BITS-1:0] stored_item_t;

  `include "bae_classifier_upset_targets.svh"

bae_upset_pkg::upset_injector injector;

  // Repair bounds: a self-correcting register at the next edge, a reset
  // synchronizer copy within two cycles, a tree copy at the next scrub visit
  // of its segment. Flips rotate through every protected group.
  initial begin
    upset_access access = new;

    injector = new(access, "classifier upset injector", "classifier_upset");
    injector.settle_cycles = 8;
    injector.every_group = 1'b1;
    injector.register_limit = 1;
    injector.synchronizer = "u_reset.";
    injector.synchronizer_limit = 2;
    injector.item_limit = SCRUB_SEGMENTS;
    injector.start();
  end

  always @(negedge clk_i) begin
    bae_upset_pkg::upset_queue_t flips;

    #1ps;
    flips = injector.step(cycle_i, cycles_i, rst_ni);
    foreach (flips[i]) injector.made(flips[i], flip_copy(flips[i]));
  end

  function automatic int unsigned report();
    return injector.report();
  endfunction

endmodule
