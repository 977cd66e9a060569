// AES lane flow-control invariants
module arr_aes_lane_checker #(
    parameter int unsigned OUT_DEPTH = 64,
    parameter int unsigned CREDIT_W = 7,
    parameter int unsigned POWERS_DEPTH = 16,
    parameter int unsigned POWERS_W = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CREDIT_W-1:0] credit_count,
    input logic [CREDIT_W-1:0] out_ram_count,
    input logic                merge_valid,
    input logic                ghash_tag_valid,
    input logic                beat_delayed_valid,
    input logic                powers_push_valid,
    input logic                powers_read,
    input logic [POWERS_W-1:0] powers_count,
    input logic                esp_lane_valid,
    input logic                hmac_accept,
    input logic                lane_esp_hmac_valid
);

  // Output reservation
  assert_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count <= CREDIT_W'(OUT_DEPTH));

  assert_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> out_ram_count < CREDIT_W'(OUT_DEPTH));

  assert_tag_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(ghash_tag_valid && beat_delayed_valid));

  // HMAC port blocks come only beside an idle stream and return after a fixed time
  assert_hmac_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hmac_accept |-> !esp_lane_valid);

  assert_hmac_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      hmac_accept |-> ##(arr_aes_pkg::HMAC_PORT_LATENCY) lane_esp_hmac_valid);

  // H power queue
  assert_powers_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      powers_push_valid |-> powers_count < POWERS_W'(POWERS_DEPTH));

  assert_powers_present :
  assert property (@(posedge clk) disable iff (!rst_n) powers_read |-> powers_count != '0);

endmodule

bind arr_aes_lane arr_aes_lane_checker #(
    .OUT_DEPTH   (arr_aes_pkg::OUT_FIFO_DEPTH),
    .CREDIT_W    (CREDIT_W),
    .POWERS_DEPTH(arr_aes_pkg::POWERS_DEPTH),
    .POWERS_W    (POWERS_COUNT_W)
) checker_inst (
    .clk                (clk),
    .rst_n              (rst_n),
    .credit_count       (credit_count),
    .out_ram_count      (out_ram_count),
    .merge_valid        (merge_valid),
    .ghash_tag_valid    (ghash_tag_valid),
    .beat_delayed_valid (delay_valid[FINISH_DELAY]),
    .powers_push_valid  (powers_push_valid),
    .powers_read        (powers_read),
    .powers_count       (powers_count),
    .esp_lane_valid     (esp_lane_valid),
    .hmac_accept        (hmac_accept),
    .lane_esp_hmac_valid(lane_esp_hmac_valid)
);

bind arr_aes_lane arr_handshake_checker #(
    .WIDTH          ($bits(arr_pkg::lane_in_t)),
    .RESET_READY_LOW(1'b1)
) input_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (esp_lane_valid),
    .ready  (lane_esp_ready),
    .payload(esp_lane_block)
);

bind arr_aes_lane arr_handshake_checker #(
    .WIDTH          ($bits(arr_pkg::lane_out_t)),
    .RESET_VALID_LOW(1'b1)
) output_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (lane_esp_valid),
    .ready  (esp_lane_ready),
    .payload(lane_esp_block)
);
