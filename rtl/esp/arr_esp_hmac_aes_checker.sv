// Lane issue and result rules of the HMAC framer's AES pass
module arr_esp_hmac_aes_checker #(
    parameter int unsigned LANES     = 2,
    parameter int unsigned DEPTH     = 64,
    parameter int unsigned COUNT_W   = 7,
    parameter int unsigned RESERVE_W = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    LANES-1:0] esp_lane_hmac_valid,
    input logic [    LANES-1:0] lane_esp_hmac_ready,
    input logic [    LANES-1:0] lane_esp_hmac_valid,
    input logic [  COUNT_W-1:0] in_flight,
    input logic [RESERVE_W-1:0] reserved,
    input logic                 aes_hmac_valid,
    input logic                 hmac_aes_ready
);

  // One block to a free lane, one result back at a time
  assert_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(esp_lane_hmac_valid));

  assert_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (esp_lane_hmac_valid & ~lane_esp_hmac_ready) == '0);

  assert_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_esp_hmac_valid));

  assert_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_esp_hmac_valid |-> in_flight != '0);

  // Every result in flight has its place in the result queue
  assert_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserved < RESERVE_W'(DEPTH));

  assert_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_hmac_valid && !hmac_aes_ready |=> aes_hmac_valid);

endmodule

bind arr_esp_hmac_aes arr_esp_hmac_aes_checker #(
    .LANES    (arr_pkg::NUM_LANES),
    .DEPTH    (DEPTH),
    .COUNT_W  (COUNT_W),
    .RESERVE_W(RESERVE_W)
) checker_inst (
    .clk                (clk),
    .rst_n              (rst_n),
    .esp_lane_hmac_valid(esp_lane_hmac_valid),
    .lane_esp_hmac_ready(lane_esp_hmac_ready),
    .lane_esp_hmac_valid(lane_esp_hmac_valid),
    .in_flight          (in_flight),
    .reserved           (reserved),
    .aes_hmac_valid     (aes_hmac_valid),
    .hmac_aes_ready     (hmac_aes_ready)
);
