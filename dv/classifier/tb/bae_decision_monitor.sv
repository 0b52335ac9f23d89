// Decision port checks that need no model
module bae_decision_monitor
  import bae_classifier_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          started_i,
    input int            cycle_i,
    input bae_decision_t decision_i,
    input logic          sda_oe_i
);

  int failures = 0;
  int decisions = 0;
  int triggers = 0;
  int errors = 0;

  function automatic void fail(input string message);
    failures++;
    $display("%%Error: decision monitor, cycle %0d: %s", cycle_i, message);
  endfunction

  // Sampled at the end of each cycle, like the trace
  always @(posedge clk_i) begin
    if (started_i) begin
      if ($isunknown({decision_i, sda_oe_i})) begin
        fail($sformatf("unknown output, decision %h sda_oe %b", decision_i, sda_oe_i));
      end else if (!rst_ni && (decision_i != '0 || sda_oe_i)) begin
        fail($sformatf("output in reset, decision %h sda_oe %b", decision_i, sda_oe_i));
      end else if (!decision_i.valid && decision_i != '0) begin
        fail($sformatf("fields without valid, decision %h", decision_i));
      end else if (decision_i.error &&
                   {decision_i.trigger, decision_i.lane_error, decision_i.bank, decision_i.score,
                    decision_i.counter} != '0) begin
        fail($sformatf("fields in an error decision, decision %h", decision_i));
      end

      if (decision_i.valid === 1'b1) begin
        decisions++;
        triggers += int'(decision_i.trigger === 1'b1);
        errors += int'(decision_i.error === 1'b1);
      end
    end
  end

  function automatic int report();
    $display("decision monitor: %0d decisions, %0d triggers, %0d errors, %0d failures", decisions,
             triggers, errors, failures);
    return failures;
  endfunction

endmodule
