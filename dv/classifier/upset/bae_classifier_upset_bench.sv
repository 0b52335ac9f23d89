// Upset injector in the classifier testbench, which fails the run before the bench finishes it
module bae_classifier_upset_bench (
    input logic clk_i,
    input logic rst_ni,
    input int   cycle_i,
    input int   cycles_i
);

  bae_classifier_upset_injector upset_injector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cycle_i (cycle_i),
      .cycles_i(cycles_i)
  );

  always @(posedge clk_i) begin
    if (cycle_i == cycles_i - 2 && upset_injector.report() != 0) begin
      $fatal(1, "classifier upset bench: upset injector failures");
    end
  end

endmodule

bind bae_classifier_tb bae_classifier_upset_bench u_upset_bench (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cycle_i (cycle),
    .cycles_i(total_cycles)
);
