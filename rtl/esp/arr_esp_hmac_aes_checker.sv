// Lane issue and result rules of the HMAC framer's AES pass
module arr_esp_hmac_aes_checker #(
    parameter int unsigned LANES     = 2,
    parameter int unsigned DEPTH     = 2048,
    parameter int unsigned COUNT_W   = 12,
    parameter int unsigned TAG_DEPTH = 32,
    parameter int unsigned TAG_W     = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  LANES-1:0] esp_lane_hmac_valid,
    input logic [  LANES-1:0] esp_lane_valid,
    input logic [  LANES-1:0] lane_esp_hmac_valid,
    input logic [COUNT_W-1:0] window_count,
    input logic [  TAG_W-1:0] tag_count,
    input logic               aes_hmac_valid,
    input logic               hmac_aes_ready
);

  // One block to a lane whose stream is idle, one result back at a time
  assert_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(esp_lane_hmac_valid));

  assert_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (esp_lane_hmac_valid & esp_lane_valid) == '0);

  assert_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_esp_hmac_valid));

  // Results still in the lanes, counted here and held against the pass's tag queue
  logic [TAG_W:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + (TAG_W + 1)'(|esp_lane_hmac_valid)
          - (TAG_W + 1)'(|lane_esp_hmac_valid);
    end
  end

  assert_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_esp_hmac_valid |-> in_flight != '0);

  assert_tag_per_result :
  assert property (@(posedge clk) disable iff (!rst_n) (TAG_W + 1)'(tag_count) == in_flight);

  assert_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count) <= TAG_DEPTH);

  assert_window_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(window_count) < DEPTH);

  assert_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_hmac_valid && !hmac_aes_ready |=> aes_hmac_valid);

endmodule

bind arr_esp_hmac_aes arr_esp_hmac_aes_checker #(
    .LANES    (arr_pkg::NUM_LANES),
    .DEPTH    (DEPTH),
    .COUNT_W  (COUNT_W),
    .TAG_DEPTH(TAG_DEPTH),
    .TAG_W    ($clog2(TAG_DEPTH + 1))
) checker_inst (
    .clk                (clk),
    .rst_n              (rst_n),
    .esp_lane_hmac_valid(esp_lane_hmac_valid),
    .esp_lane_valid     (esp_lane_valid),
    .lane_esp_hmac_valid(lane_esp_hmac_valid),
    .window_count       (window_count),
    .tag_count          (tag_count),
    .aes_hmac_valid     (aes_hmac_valid),
    .hmac_aes_ready     (hmac_aes_ready)
);
