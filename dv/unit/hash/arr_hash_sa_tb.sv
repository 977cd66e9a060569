// Hash cluster with the SA engine's HMAC state requester on its SA port
module arr_hash_sa_tb
  import arr_pkg::*;
  import arr_hash_pkg::*;
(
    input  logic                            clk,
    // The bound checkers sample rst_n in their disable clauses
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            esp_hash_open_valid,
    output logic                            hash_esp_open_ready,
    output logic         [   CONTEXT_W-1:0] hash_esp_open_context,
    input  hash_open_t                      esp_hash_open,
    input  logic                            lane_hash_chunk_valid,
    output logic                            hash_lane_chunk_ready,
    input  hash_chunk_t                     lane_hash_chunk,
    output logic         [NUM_CONTEXTS-1:0] hash_lane_room,
    output logic                            hash_esp_result_valid,
    input  logic                            esp_hash_result_ready,
    output hash_result_t                    hash_esp_result,
    output logic         [   NUM_CORES-1:0] hash_core_busy,
    input  logic                            engine_hmac_request_valid,
    output logic                            hmac_engine_request_ready,
    input  auth_e                           engine_hmac_request_auth,
    input  logic         [     STATE_W-1:0] engine_hmac_request_key,
    output logic                            hmac_engine_result_valid,
    input  logic                            engine_hmac_result_ready,
    output logic         [     STATE_W-1:0] hmac_engine_result_inner,
    output logic         [     STATE_W-1:0] hmac_engine_result_outer
);

  logic sa_hash_open_valid;
  logic hash_sa_open_ready;
  logic [CONTEXT_W-1:0] hash_sa_open_context;
  hash_alg_e sa_hash_open_alg;
  logic sa_hash_chunk_valid;
  logic hash_sa_chunk_ready;
  hash_chunk_t sa_hash_chunk;
  logic hash_sa_result_valid;
  logic sa_hash_result_ready;
  hash_result_t hash_sa_result;

  arr_hash hash (
      .clk                  (clk),
      .rst_n                (rst_n),
      .esp_hash_open_valid  (esp_hash_open_valid),
      .hash_esp_open_ready  (hash_esp_open_ready),
      .hash_esp_open_context(hash_esp_open_context),
      .esp_hash_open        (esp_hash_open),
      .lane_hash_chunk_valid(lane_hash_chunk_valid),
      .hash_lane_chunk_ready(hash_lane_chunk_ready),
      .lane_hash_chunk      (lane_hash_chunk),
      .hash_lane_room       (hash_lane_room),
      .hash_esp_result_valid(hash_esp_result_valid),
      .esp_hash_result_ready(esp_hash_result_ready),
      .hash_esp_result      (hash_esp_result),
      .sa_hash_open_valid   (sa_hash_open_valid),
      .hash_sa_open_ready   (hash_sa_open_ready),
      .hash_sa_open_context (hash_sa_open_context),
      .sa_hash_open_alg     (sa_hash_open_alg),
      .sa_hash_chunk_valid  (sa_hash_chunk_valid),
      .hash_sa_chunk_ready  (hash_sa_chunk_ready),
      .sa_hash_chunk        (sa_hash_chunk),
      .hash_sa_result_valid (hash_sa_result_valid),
      .sa_hash_result_ready (sa_hash_result_ready),
      .hash_sa_result       (hash_sa_result),
      .hash_core_busy       (hash_core_busy)
  );

  arr_sa_hmac hmac (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_hmac_request_valid(engine_hmac_request_valid),
      .hmac_engine_request_ready(hmac_engine_request_ready),
      .engine_hmac_request_auth (engine_hmac_request_auth),
      .engine_hmac_request_key  (engine_hmac_request_key),
      .hmac_engine_result_valid (hmac_engine_result_valid),
      .engine_hmac_result_ready (engine_hmac_result_ready),
      .hmac_engine_result_inner (hmac_engine_result_inner),
      .hmac_engine_result_outer (hmac_engine_result_outer),
      .sa_hash_open_valid       (sa_hash_open_valid),
      .hash_sa_open_ready       (hash_sa_open_ready),
      .hash_sa_open_context     (hash_sa_open_context),
      .sa_hash_open_alg         (sa_hash_open_alg),
      .sa_hash_chunk_valid      (sa_hash_chunk_valid),
      .hash_sa_chunk_ready      (hash_sa_chunk_ready),
      .sa_hash_chunk            (sa_hash_chunk),
      .hash_sa_result_valid     (hash_sa_result_valid),
      .sa_hash_result_ready     (sa_hash_result_ready),
      .hash_sa_result           (hash_sa_result)
  );

endmodule
