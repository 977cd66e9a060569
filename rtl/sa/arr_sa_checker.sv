// SA cache port rules: held transfers, fixed port latency
module arr_sa_checker
  import arr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hit_valid,
    input logic                            hit_ready,
    input sa_hit_t                         hit,
    input logic                            done_valid,
    input logic                            done_ready,
    input job_done_t                       done,
    input logic                            rd_cmd_valid,
    input logic                            rd_cmd_ready,
    input dma_cmd_t                        rd_cmd,
    input logic                            wr_cmd_valid,
    input logic                            wr_cmd_ready,
    input dma_cmd_t                        wr_cmd,
    input logic                            wr_data_valid,
    input logic                            wr_data_ready,
    input dma_wr_beat_t                    wr_data,
    input logic                            state_rd_valid,
    input logic                            state_rd_result,
    input logic         [   NUM_LANES-1:0] key_rd_valid,
    input logic         [   NUM_LANES-1:0] key_rd_result,
    input logic                            auth_rd_valid,
    input logic                            auth_rd_result,
    input logic                            hmac_request_valid,
    input logic                            hmac_request_ready,
    input auth_e                           hmac_request_auth,
    input logic         [AUTH_STATE_W-1:0] hmac_request_key
);

  assert_hit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_valid && !hit_ready) |=> (hit_valid && $stable(
      hit
  )));

  assert_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && !done_ready) |=> (done_valid && $stable(
      done
  )));

  assert_rd_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_cmd_valid && !rd_cmd_ready) |=> (rd_cmd_valid && $stable(
      rd_cmd
  )));

  assert_wr_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_cmd_valid && !wr_cmd_ready) |=> (wr_cmd_valid && $stable(
      wr_cmd
  )));

  assert_wr_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_data_valid && !wr_data_ready) |=> (wr_data_valid && $stable(
      wr_data
  )));

  assert_wr_data_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid |-> (wr_data.bytes != '0 && wr_data.bytes <= BEAT_COUNT_W'(32)));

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
  end

  assert_auth_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      auth_rd_valid |-> ##(SA_PORT_LATENCY) auth_rd_result);

  assert_auth_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) auth_rd_result |-> $past(
      auth_rd_valid, SA_PORT_LATENCY
  ));

  assert_hmac_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hmac_request_valid && !hmac_request_ready) |=> (hmac_request_valid && $stable(
      hmac_request_auth
  ) && $stable(
      hmac_request_key
  )));

endmodule

bind arr_sa arr_sa_checker checker_inst (
    .clk               (clk),
    .rst_n             (rst_n),
    .hit_valid         (sa_esp_hit_valid),
    .hit_ready         (esp_sa_hit_ready),
    .hit               (sa_esp_hit),
    .done_valid        (sa_sched_done_valid),
    .done_ready        (sched_sa_done_ready),
    .done              (sa_sched_done),
    .rd_cmd_valid      (sa_dma_rd_cmd_valid),
    .rd_cmd_ready      (dma_sa_rd_cmd_ready),
    .rd_cmd            (sa_dma_rd_cmd),
    .wr_cmd_valid      (sa_dma_wr_cmd_valid),
    .wr_cmd_ready      (dma_sa_wr_cmd_ready),
    .wr_cmd            (sa_dma_wr_cmd),
    .wr_data_valid     (sa_dma_wr_data_valid),
    .wr_data_ready     (dma_sa_wr_data_ready),
    .wr_data           (sa_dma_wr_data),
    .state_rd_valid    (esp_sa_state_rd_valid),
    .state_rd_result   (sa_esp_state_rd_valid),
    .key_rd_valid      (esp_sa_key_rd_valid),
    .key_rd_result     (sa_esp_key_valid),
    .auth_rd_valid     (esp_sa_auth_rd_valid),
    .auth_rd_result    (sa_esp_auth_valid),
    .hmac_request_valid(hmac_request_valid),
    .hmac_request_ready(hmac_request_ready),
    .hmac_request_auth (hmac_request_auth),
    .hmac_request_key  (hmac_request_key)
);
