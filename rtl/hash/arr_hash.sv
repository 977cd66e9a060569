// Hash cluster: 32 contexts, eight SHA cores, padding, HMAC, the ICV compare, and state
// contexts for the SA engine's HMAC key blocks
module arr_hash
  import arr_hash_pkg::*;
(
    input  logic                            clk,
    // The bound checkers sample rst_n in their disable clauses, which Verilator reports as a
    // synchronous use of an asynchronous reset.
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
    input  logic                            sa_hash_open_valid,
    output logic                            hash_sa_open_ready,
    output logic         [   CONTEXT_W-1:0] hash_sa_open_context,
    input  hash_alg_e                       sa_hash_open_alg,
    input  logic                            sa_hash_chunk_valid,
    output logic                            hash_sa_chunk_ready,
    input  hash_chunk_t                     sa_hash_chunk,
    output logic                            hash_sa_result_valid,
    input  logic                            sa_hash_result_ready,
    output hash_result_t                    hash_sa_result,
    output logic         [   NUM_CORES-1:0] hash_core_busy
);

  // Requesters
  logic open_valid;
  logic open_ready;
  logic [CONTEXT_W-1:0] open_context;
  hash_open_t open_request;
  logic open_sa;
  logic open_fire;
  logic chunk_valid;
  logic chunk_ready;
  hash_chunk_t chunk;
  logic result_valid;
  logic result_ready;
  logic result_for_sa;
  hash_result_t result_data;

  arr_hash_requests requests (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .esp_hash_open_valid          (esp_hash_open_valid),
      .hash_esp_open_ready          (hash_esp_open_ready),
      .esp_hash_open                (esp_hash_open),
      .sa_hash_open_valid           (sa_hash_open_valid),
      .hash_sa_open_ready           (hash_sa_open_ready),
      .sa_hash_open_alg             (sa_hash_open_alg),
      .contexts_requests_open_ready (open_ready),
      .requests_contexts_open_valid (open_valid),
      .requests_contexts_open       (open_request),
      .requests_contexts_open_sa    (open_sa),
      .lane_hash_chunk_valid        (lane_hash_chunk_valid),
      .hash_lane_chunk_ready        (hash_lane_chunk_ready),
      .lane_hash_chunk              (lane_hash_chunk),
      .sa_hash_chunk_valid          (sa_hash_chunk_valid),
      .hash_sa_chunk_ready          (hash_sa_chunk_ready),
      .sa_hash_chunk                (sa_hash_chunk),
      .contexts_requests_chunk_ready(chunk_ready),
      .requests_contexts_chunk_valid(chunk_valid),
      .requests_contexts_chunk      (chunk),
      .result_requests_valid        (result_valid),
      .result_requests_for_sa       (result_for_sa),
      .requests_result_ready        (result_ready),
      .hash_esp_result_valid        (hash_esp_result_valid),
      .esp_hash_result_ready        (esp_hash_result_ready),
      .hash_sa_result_valid         (hash_sa_result_valid),
      .sa_hash_result_ready         (sa_hash_result_ready)
  );

  assign open_fire = open_valid && open_ready;
  assign hash_esp_open_context = open_context;
  assign hash_sa_open_context = open_context;
  assign hash_esp_result = result_data;
  assign hash_sa_result = result_data;

  // Context table and buffers
  logic contexts_result_icv_valid;
  logic [CONTEXT_W:0] contexts_result_icv_addr;
  logic [127:0] contexts_result_icv_data;
  logic [NUM_CONTEXTS-1:0] contexts_result_icv_complete;
  logic [NUM_CONTEXTS-1:0] contexts_result_for_sa;
  logic [NUM_CONTEXTS-1:0] contexts_dispatch_available;
  logic [NUM_CONTEXTS-1:0] contexts_dispatch_continuable;
  logic [NUM_CONTEXTS-1:0] contexts_dispatch_ends_hash;
  logic dispatch_contexts_claim_valid;
  logic [CONTEXT_W-1:0] dispatch_contexts_claim_context;
  logic [CONTEXT_W-1:0] dispatch_contexts_lookup_context;
  hash_block_info_t contexts_dispatch_block;
  logic dispatch_contexts_grant_valid;
  logic loader_contexts_read_valid;
  logic [CONTEXT_W+3:0] loader_contexts_read_addr;
  logic [127:0] contexts_loader_read_data;
  logic loader_contexts_free_valid;
  logic [CONTEXT_W-1:0] loader_contexts_free_context;
  logic dispatch_contexts_release_valid;
  logic [CONTEXT_W-1:0] dispatch_contexts_release_context;
  logic result_contexts_retire_valid;
  logic [CONTEXT_W-1:0] result_contexts_retire_context;

  arr_hash_contexts contexts (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .request_open_valid               (open_valid),
      .request_open_ready               (open_ready),
      .request_open_context             (open_context),
      .request_open_alg                 (open_request.alg),
      .request_open_mode                (open_request.mode),
      .request_open_sa                  (open_sa),
      .request_chunk_valid              (chunk_valid),
      .request_chunk_ready              (chunk_ready),
      .request_chunk                    (chunk),
      .hash_lane_room                   (hash_lane_room),
      .contexts_result_icv_valid        (contexts_result_icv_valid),
      .contexts_result_icv_addr         (contexts_result_icv_addr),
      .contexts_result_icv_data         (contexts_result_icv_data),
      .contexts_result_icv_complete     (contexts_result_icv_complete),
      .contexts_result_for_sa           (contexts_result_for_sa),
      .contexts_dispatch_available      (contexts_dispatch_available),
      .contexts_dispatch_continuable    (contexts_dispatch_continuable),
      .contexts_dispatch_ends_hash      (contexts_dispatch_ends_hash),
      .dispatch_contexts_claim_valid    (dispatch_contexts_claim_valid),
      .dispatch_contexts_claim_context  (dispatch_contexts_claim_context),
      .dispatch_contexts_lookup_context (dispatch_contexts_lookup_context),
      .contexts_dispatch_block          (contexts_dispatch_block),
      .dispatch_contexts_grant_valid    (dispatch_contexts_grant_valid),
      .loader_contexts_read_valid       (loader_contexts_read_valid),
      .loader_contexts_read_addr        (loader_contexts_read_addr),
      .contexts_loader_read_data        (contexts_loader_read_data),
      .loader_contexts_free_valid       (loader_contexts_free_valid),
      .loader_contexts_free_context     (loader_contexts_free_context),
      .dispatch_contexts_release_valid  (dispatch_contexts_release_valid),
      .dispatch_contexts_release_context(dispatch_contexts_release_context),
      .result_contexts_retire_valid     (result_contexts_retire_valid),
      .result_contexts_retire_context   (result_contexts_retire_context)
  );

  // Dispatch and loader
  logic [NUM_CORES-1:0] core_dispatch_request;
  logic [NUM_CORES-1:0] core_dispatch_live;
  logic [NUM_CORES-1:0] core_dispatch_running;
  hash_job_t core_dispatch_current[NUM_CORES];
  logic [NUM_CORES-1:0] dispatch_core_grant;
  hash_job_t dispatch_core_job;
  logic [NUM_CORES-1:0] loader_core_word_valid;
  logic [2:0] loader_core_word_index;
  logic [127:0] loader_core_word;
  logic [NUM_CORES-1:0] loader_core_chain_valid;
  hash_words_t loader_core_chain;
  logic [NUM_CORES-1:0] loader_core_done;
  logic [NUM_CORES-1:0] core_out_valid;
  hash_out_t core_out[NUM_CORES];
  logic [NUM_CORES-1:0] core_out_taken;
  logic dispatch_result_valid;
  hash_out_t dispatch_result;
  logic result_dispatch_pop;

  arr_hash_dispatch dispatch (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .open_fire                        (open_fire),
      .open_context                     (open_context),
      .open_request                     (open_request),
      .core_dispatch_request            (core_dispatch_request),
      .core_dispatch_live               (core_dispatch_live),
      .core_dispatch_running            (core_dispatch_running),
      .core_dispatch_current            (core_dispatch_current),
      .dispatch_core_grant              (dispatch_core_grant),
      .dispatch_core_job                (dispatch_core_job),
      .loader_core_word_valid           (loader_core_word_valid),
      .loader_core_word_index           (loader_core_word_index),
      .loader_core_word                 (loader_core_word),
      .loader_core_chain_valid          (loader_core_chain_valid),
      .loader_core_chain                (loader_core_chain),
      .loader_core_done                 (loader_core_done),
      .core_out_valid                   (core_out_valid),
      .core_out                         (core_out),
      .core_out_taken                   (core_out_taken),
      .contexts_dispatch_available      (contexts_dispatch_available),
      .contexts_dispatch_continuable    (contexts_dispatch_continuable),
      .contexts_dispatch_ends_hash      (contexts_dispatch_ends_hash),
      .dispatch_contexts_claim_valid    (dispatch_contexts_claim_valid),
      .dispatch_contexts_claim_context  (dispatch_contexts_claim_context),
      .dispatch_contexts_lookup_context (dispatch_contexts_lookup_context),
      .contexts_dispatch_block          (contexts_dispatch_block),
      .dispatch_contexts_grant_valid    (dispatch_contexts_grant_valid),
      .loader_contexts_read_valid       (loader_contexts_read_valid),
      .loader_contexts_read_addr        (loader_contexts_read_addr),
      .contexts_loader_read_data        (contexts_loader_read_data),
      .loader_contexts_free_valid       (loader_contexts_free_valid),
      .loader_contexts_free_context     (loader_contexts_free_context),
      .dispatch_contexts_release_valid  (dispatch_contexts_release_valid),
      .dispatch_contexts_release_context(dispatch_contexts_release_context),
      .dispatch_result_valid            (dispatch_result_valid),
      .dispatch_result                  (dispatch_result),
      .result_dispatch_pop              (result_dispatch_pop)
  );

  // Cores
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_core
    arr_hash_core core (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .core_dispatch_request  (core_dispatch_request[k]),
        .core_dispatch_live     (core_dispatch_live[k]),
        .core_dispatch_running  (core_dispatch_running[k]),
        .core_dispatch_current  (core_dispatch_current[k]),
        .dispatch_core_grant    (dispatch_core_grant[k]),
        .dispatch_core_job      (dispatch_core_job),
        .loader_core_word_valid (loader_core_word_valid[k]),
        .loader_core_word_index (loader_core_word_index),
        .loader_core_word       (loader_core_word),
        .loader_core_chain_valid(loader_core_chain_valid[k]),
        .loader_core_chain      (loader_core_chain),
        .loader_core_done       (loader_core_done[k]),
        .core_out_valid         (core_out_valid[k]),
        .core_out_taken         (core_out_taken[k]),
        .core_out               (core_out[k]),
        .core_busy              (hash_core_busy[k])
    );
  end

  // Results
  arr_hash_result result (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .dispatch_result_valid         (dispatch_result_valid),
      .dispatch_result               (dispatch_result),
      .result_dispatch_pop           (result_dispatch_pop),
      .contexts_result_icv_valid     (contexts_result_icv_valid),
      .contexts_result_icv_addr      (contexts_result_icv_addr),
      .contexts_result_icv_data      (contexts_result_icv_data),
      .contexts_result_icv_complete  (contexts_result_icv_complete),
      .contexts_result_for_sa        (contexts_result_for_sa),
      .hash_esp_result_valid         (result_valid),
      .esp_hash_result_ready         (result_ready),
      .hash_esp_result               (result_data),
      .result_for_sa                 (result_for_sa),
      .result_contexts_retire_valid  (result_contexts_retire_valid),
      .result_contexts_retire_context(result_contexts_retire_context)
  );

endmodule
