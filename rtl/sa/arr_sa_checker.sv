// Beat shape, fixed port latency and repair of the SA cache
module arr_sa_checker
  import arr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    wr_data_valid,
    input logic [BEAT_COUNT_W-1:0] wr_data_bytes,
    input logic                    state_rd_valid,
    input logic                    state_rd_result,
    input logic [   NUM_LANES-1:0] key_rd_valid,
    input logic [   NUM_LANES-1:0] key_rd_result,
    input logic                    auth_rd_valid,
    input logic                    auth_rd_result,
    input logic                    state_error,
    input logic [   NUM_LANES-1:0] key_error,
    input logic                    store_error
);

  assert_wr_data_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid |-> (wr_data_bytes != '0 && wr_data_bytes <= BEAT_COUNT_W'(32)));

  assert_state_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_rd_valid |-> ##(SA_PORT_LATENCY) state_rd_result);

  assert_state_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) state_rd_result |-> $past(
      state_rd_valid, SA_PORT_LATENCY
  ));

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assert_key_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        key_rd_valid[lane] |-> ##(SA_PORT_LATENCY) key_rd_result[lane]);

    // A job failed by a bad key always has its entry repaired, so the SA is poisoned
    assert_key_error_repaired :
    assert property (@(posedge clk) disable iff (!rst_n)
        key_rd_result[lane] && key_error[lane] |-> store_error);
  end

  assert_auth_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      auth_rd_valid |-> ##(SA_PORT_LATENCY) auth_rd_result);

  assert_auth_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) auth_rd_result |-> $past(
      auth_rd_valid, SA_PORT_LATENCY
  ));

  assert_state_error_repaired :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_rd_result && state_error |-> store_error);

endmodule

bind arr_sa arr_sa_checker checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_data_valid  (sa_dma_wr_data_valid),
    .wr_data_bytes  (sa_dma_wr_data.bytes),
    .state_rd_valid (esp_sa_state_rd_valid),
    .state_rd_result(sa_esp_state_rd_valid),
    .key_rd_valid   (esp_sa_key_rd_valid),
    .key_rd_result  (sa_esp_key_valid),
    .auth_rd_valid  (esp_sa_auth_rd_valid),
    .auth_rd_result (sa_esp_auth_valid),
    .state_error    (sa_esp_state_error),
    .key_error      (sa_esp_key_error),
    .store_error    (store_error_valid)
);


bind arr_sa arr_handshake_checker #(
    .WIDTH($bits(sa_hit_t))
) hit_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sa_esp_hit_valid),
    .ready  (esp_sa_hit_ready),
    .payload(sa_esp_hit)
);

bind arr_sa arr_handshake_checker #(
    .WIDTH($bits(job_done_t))
) done_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sa_sched_done_valid),
    .ready  (sched_sa_done_ready),
    .payload(sa_sched_done)
);

bind arr_sa arr_handshake_checker #(
    .WIDTH   ($bits(dma_cmd_t)),
    .CHANNELS(2)
) dma_cmd_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({sa_dma_rd_cmd_valid, sa_dma_wr_cmd_valid}),
    .ready  ({dma_sa_rd_cmd_ready, dma_sa_wr_cmd_ready}),
    .payload({sa_dma_rd_cmd, sa_dma_wr_cmd})
);

bind arr_sa arr_handshake_checker #(
    .WIDTH($bits(dma_wr_beat_t))
) dma_data_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sa_dma_wr_data_valid),
    .ready  (dma_sa_wr_data_ready),
    .payload(sa_dma_wr_data)
);

bind arr_sa arr_handshake_checker #(
    .WIDTH($bits(auth_e) + AUTH_STATE_W)
) hmac_request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (hmac_request_valid),
    .ready  (hmac_request_ready),
    .payload({hmac_request_auth, hmac_request_key})
);

// The tag RAMs share the scrub port rules of the SECDED RAM
bind arr_sa_tags arr_ecc_ram_1r1w_checker tags_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .scrub_valid     (scrub_valid),
    .scrub_ready     (scrub_ready),
    .read_enable     (read_enable),
    .fix_valid_q     (fix_valid_q),
    .write_enable    (write_valid),
    .ram_write_enable(ram_write_enable)
);
