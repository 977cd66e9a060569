// FIFO invariants
module arr_fifo_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // The bound is implied by the width when DEPTH fills it
  if (DEPTH < (1 << COUNT_W) - 1) begin : gen_bound
    assert_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  end

  assert_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  assert_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !in_ready);

  assert_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready && !(out_valid && out_ready)) |=> count == $past(count) + 1'b1);

endmodule

bind arr_fifo arr_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) checker_inst (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
