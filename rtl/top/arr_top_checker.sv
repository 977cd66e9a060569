// Assertion gate for power-up from a random state
module arr_top_checker (
    input logic clk,
    input logic rst_n
);

  // Two-state simulation gives an asynchronous reset no event when its net powers up low, so
  // until the first clock edge in reset the flops keep their random power-up values, and a
  // reset that falls in the same time step as that edge is sampled high. We hold every
  // assertion off until rst_n has been seen low at a clock edge, and turn them on at the
  // following falling edge, where no property samples.
  bit reset_clocked;
  bit assertions_on;

  initial begin
    reset_clocked = 1'b0;
    assertions_on = 1'b0;
    $assertoff;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clocked <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (reset_clocked && !assertions_on) begin
      assertions_on <= 1'b1;
      $asserton;
    end
  end

endmodule

bind arr_top arr_top_checker checker_inst (
    .clk  (clk),
    .rst_n(rst_n)
);
