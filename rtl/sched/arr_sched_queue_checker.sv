// Dispatch queue never overflows its RAM or its output stage
module arr_sched_queue_checker #(
    parameter int unsigned DEPTH   = 256,
    parameter int unsigned COUNT_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic [COUNT_W-1:0] count,
    input logic               read_pending,
    input logic               stage_in_ready
);

  assert_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> 32'(count) < DEPTH);

  assert_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> stage_in_ready);

endmodule

bind arr_sched_queue arr_sched_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) checker_inst (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .count         (count),
    .read_pending  (read_pending),
    .stage_in_ready(stage_in_ready)
);
