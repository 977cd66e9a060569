// Dispatch credits and loader queue room
module arr_hash_dispatch_checker #(
    parameter int unsigned CREDIT_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                d1_valid,
    input logic                load_queue_ready,
    input logic [CREDIT_W-1:0] credits,
    input logic                decide_reserve
);

  // Each core has at most one grant outstanding, so the loader queue never refuses one
  assert_load_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> load_queue_ready);

  assert_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits <= CREDIT_W'(arr_hash_pkg::RESULT_DEPTH));

  assert_credit_spent_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) decide_reserve |-> credits != '0);

endmodule

bind arr_hash_dispatch arr_hash_dispatch_checker #(
    .CREDIT_W(CREDIT_W)
) checker_inst (
    .clk             (clk),
    .rst_n           (rst_n),
    .d1_valid        (d1_valid),
    .load_queue_ready(load_queue_ready),
    .credits         (credits),
    .decide_reserve  (decide_reserve)
);
