// Result queue room and the fixed compare latency
module arr_hash_result_checker (
    input logic clk,
    input logic rst_n,
    input logic dispatch_result_valid,
    input logic queue_ready,
    input logic result_dispatch_pop,
    input logic hash_esp_result_valid,
    input logic esp_hash_result_ready
);

  // Results are granted against credits, so the queue always has room
  assert_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_result_valid |-> queue_ready);

  // Every result reaches the output register three cycles after it leaves the queue
  assert_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_dispatch_pop |-> ##3 hash_esp_result_valid);

  assert_output_free_at_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_dispatch_pop |-> !hash_esp_result_valid || esp_hash_result_ready);

endmodule

bind arr_hash_result arr_hash_result_checker checker_inst (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dispatch_result_valid(dispatch_result_valid),
    .queue_ready          (queue_ready),
    .result_dispatch_pop  (result_dispatch_pop),
    .hash_esp_result_valid(hash_esp_result_valid),
    .esp_hash_result_ready(esp_hash_result_ready)
);
