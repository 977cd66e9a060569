// Requester merge of the hash cluster. The ESP engine and its lanes use the cluster for packets,
// and the SA engine opens state contexts for the HMAC key blocks of sa_add. A requester that
// waits gets the open or chunk port for the next cycle from a turn flop, so every ready stays a
// function of flops. Each context remembers who opened it, and its result goes back there.
module arr_hash_requests
  import arr_hash_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Opens
    input  logic        esp_hash_open_valid,
    output logic        hash_esp_open_ready,
    input  hash_open_t  esp_hash_open,
    input  logic        sa_hash_open_valid,
    output logic        hash_sa_open_ready,
    input  hash_alg_e   sa_hash_open_alg,
    input  logic        contexts_requests_open_ready,
    output logic        requests_contexts_open_valid,
    output hash_open_t  requests_contexts_open,
    output logic        requests_contexts_open_sa,
    // Chunks
    input  logic        lane_hash_chunk_valid,
    output logic        hash_lane_chunk_ready,
    input  hash_chunk_t lane_hash_chunk,
    input  logic        sa_hash_chunk_valid,
    output logic        hash_sa_chunk_ready,
    input  hash_chunk_t sa_hash_chunk,
    input  logic        contexts_requests_chunk_ready,
    output logic        requests_contexts_chunk_valid,
    output hash_chunk_t requests_contexts_chunk,
    // Results
    input  logic        result_requests_valid,
    input  logic        result_requests_for_sa,
    output logic        requests_result_ready,
    output logic        hash_esp_result_valid,
    input  logic        esp_hash_result_ready,
    output logic        hash_sa_result_valid,
    input  logic        sa_hash_result_ready
);

  logic sa_open_turn;
  logic sa_chunk_turn;

  // Turns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_open_turn  <= 1'b0;
      sa_chunk_turn <= 1'b0;
    end else begin
      sa_open_turn  <= sa_hash_open_valid && !hash_sa_open_ready;
      sa_chunk_turn <= sa_hash_chunk_valid && !hash_sa_chunk_ready;
    end
  end

  // Opens
  assign hash_esp_open_ready = contexts_requests_open_ready && !sa_open_turn;
  assign hash_sa_open_ready = contexts_requests_open_ready && sa_open_turn;
  assign requests_contexts_open_valid = sa_open_turn ? sa_hash_open_valid : esp_hash_open_valid;
  assign requests_contexts_open_sa = sa_open_turn;

  always_comb begin
    requests_contexts_open = esp_hash_open;
    if (sa_open_turn) begin
      requests_contexts_open.mode = HASH_STATE;
      requests_contexts_open.alg = sa_hash_open_alg;
      requests_contexts_open.inner_state = '0;
      requests_contexts_open.outer_state = '0;
    end
  end

  // Chunks
  assign hash_lane_chunk_ready = contexts_requests_chunk_ready && !sa_chunk_turn;
  assign hash_sa_chunk_ready = contexts_requests_chunk_ready && sa_chunk_turn;
  assign requests_contexts_chunk_valid = sa_chunk_turn ? sa_hash_chunk_valid : lane_hash_chunk_valid;
  assign requests_contexts_chunk = sa_chunk_turn ? sa_hash_chunk : lane_hash_chunk;

  // Results
  assign hash_esp_result_valid = result_requests_valid && !result_requests_for_sa;
  assign hash_sa_result_valid = result_requests_valid && result_requests_for_sa;
  assign requests_result_ready = result_requests_for_sa ? sa_hash_result_ready :
                                                          esp_hash_result_ready;

endmodule
