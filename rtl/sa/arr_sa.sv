// SA cache and key store
//
// Lookups run in request order through a hashed 4-way, 256-set cache over the host SA
// table. Hits pin their entry and go to the ESP, misses and SA commands are worked by one
// engine that fills, evicts through a victim buffer and talks to the key engine, and
// failures complete straight to the scheduler. Every port is registered at this level.
module arr_sa
  import arr_pkg::*;
  import arr_sa_pkg::*;
  import arr_hash_pkg::*;
#(
    parameter bit PKA_EN = 1'b1,
    parameter bit CHACHA_EN = 1'b1
) (
    input  logic                                             clk,
    // The bound checker samples rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             sched_sa_req_valid,
    output logic                                             sa_sched_req_ready,
    input  sa_req_t                                          sched_sa_req,
    output logic                                             sa_esp_hit_valid,
    input  logic                                             esp_sa_hit_ready,
    output sa_hit_t                                          sa_esp_hit,
    output logic                                             sa_sched_done_valid,
    input  logic                                             sched_sa_done_ready,
    output job_done_t                                        sa_sched_done,
    input  logic                                             esp_sa_state_rd_valid,
    input  logic          [  SA_ENTRY_W-1:0]                 esp_sa_state_rd_entry,
    output logic                                             sa_esp_state_rd_valid,
    output sa_params_t                                       sa_esp_params,
    output sa_state_t                                        sa_esp_state,
    input  logic                                             esp_sa_state_wr_valid,
    input  logic          [  SA_ENTRY_W-1:0]                 esp_sa_state_wr_entry,
    input  sa_state_t                                        esp_sa_state_wr,
    output sa_window_t                                       sa_esp_window,
    input  logic                                             esp_sa_window_wr_valid,
    input  sa_window_t                                       esp_sa_window_wr,
    input  logic          [   NUM_LANES-1:0]                 esp_sa_key_rd_valid,
    input  logic          [   NUM_LANES-1:0][SA_ENTRY_W-1:0] esp_sa_key_rd_entry,
    output logic          [   NUM_LANES-1:0]                 sa_esp_key_valid,
    output sa_keys_t      [   NUM_LANES-1:0]                 sa_esp_keys,
    input  logic                                             esp_sa_auth_rd_valid,
    input  logic          [  SA_ENTRY_W-1:0]                 esp_sa_auth_rd_entry,
    output logic                                             sa_esp_auth_valid,
    output sa_auth_t                                         sa_esp_auth,
    output logic                                             sa_esp_auth_error,
    output logic          [   NUM_LANES-1:0]                 sa_esp_key_error,
    input  logic                                             esp_sa_unpin_valid,
    input  logic          [  SA_ENTRY_W-1:0]                 esp_sa_unpin_entry,
    input  logic          [      ADDR_W-1:0]                 host_sa_table_base,
    input  logic                                             host_sa_key_load,
    input  logic                                             host_sa_zeroize,
    output logic                                             sa_host_key_loaded,
    output logic                                             sa_host_zeroize_busy,
    input  logic          [           255:0]                 device_key,
    input  logic                                             device_key_valid,
    output logic                                             sa_dma_rd_cmd_valid,
    input  logic                                             dma_sa_rd_cmd_ready,
    output dma_cmd_t                                         sa_dma_rd_cmd,
    input  logic                                             dma_sa_rd_data_valid,
    output logic                                             sa_dma_rd_data_ready,
    input  dma_rd_beat_t                                     dma_sa_rd_data,
    output logic                                             sa_dma_wr_cmd_valid,
    input  logic                                             dma_sa_wr_cmd_ready,
    output dma_cmd_t                                         sa_dma_wr_cmd,
    output logic                                             sa_dma_wr_data_valid,
    input  logic                                             dma_sa_wr_data_ready,
    output dma_wr_beat_t                                     sa_dma_wr_data,
    input  logic                                             dma_sa_wr_resp_valid,
    output logic                                             sa_dma_wr_resp_ready,
    input  dma_wr_resp_t                                     dma_sa_wr_resp,
    output logic                                             sa_dma_mark_cmd_valid,
    input  logic                                             dma_sa_mark_cmd_ready,
    output dma_cmd_t                                         sa_dma_mark_cmd,
    output logic                                             sa_dma_mark_data_valid,
    input  logic                                             dma_sa_mark_data_ready,
    output dma_wr_beat_t                                     sa_dma_mark_data,
    input  logic                                             dma_sa_mark_resp_valid,
    output logic                                             sa_dma_mark_resp_ready,
    input  dma_wr_resp_t                                     dma_sa_mark_resp,
    output logic                                             sa_host_err_valid,
    output err_event_t                                       sa_host_err,
    output logic                                             sa_esp_state_error,
    output logic                                             sa_err_scrub_ready,
    input  logic                                             err_sa_scrub_valid,
    // Scrub addresses above the cache size are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [SCRUB_ADDR_W-1:0]                 err_sa_scrub_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             sa_err_scrub_result_valid,
    output scrub_result_t                                    sa_err_scrub_result,
    output logic                                             sa_err_victim_result_valid,
    output scrub_result_t                                    sa_err_victim_result,
    input  logic                                             err_sa_inject_valid,
    input  ecc_memory_e                                      err_sa_inject_memory,
    input  ecc_inject_t                                      err_sa_inject,
    output logic                                             sa_err_inject_applied,
    // A build without the PKA leaves the unwrap port idle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                             pka_sa_unwrap_req_valid,
    input  unwrap_in_t                                       pka_sa_unwrap_req,
    input  logic                                             pka_sa_unwrap_rsp_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             sa_pka_unwrap_req_ready,
    output logic                                             sa_pka_unwrap_rsp_valid,
    output unwrap_out_t                                      sa_pka_unwrap_rsp,
    output logic                                             sa_hash_open_valid,
    input  logic                                             hash_sa_open_ready,
    input  logic          [   CONTEXT_W-1:0]                 hash_sa_open_context,
    output hash_alg_e                                        sa_hash_open_alg,
    output logic                                             sa_hash_chunk_valid,
    input  logic                                             hash_sa_chunk_ready,
    output hash_chunk_t                                      sa_hash_chunk,
    input  logic                                             hash_sa_result_valid,
    output logic                                             sa_hash_result_ready,
    input  hash_result_t                                     hash_sa_result
);

  // Request queue
  logic req_valid;
  logic req_ready;
  sa_req_t req;

  // Lookup and engine
  logic lookup_hit_valid;
  logic lookup_hit_ready;
  sa_hit_t lookup_hit;
  logic lookup_done_valid;
  logic lookup_done_ready;
  job_done_t lookup_done;
  logic miss_valid;
  sa_miss_t miss;
  logic complete_valid;
  logic [MISS_W-1:0] complete_id;
  logic complete_replay;
  logic tag_write_valid;
  logic [SA_ENTRY_W-1:0] tag_write_entry;
  sa_tag_t tag_write_tag;
  logic poison_valid;
  logic poison_ready;
  logic [SA_IDX_W-1:0] poison_index;
  logic poison_value;
  logic [SA_ENTRY_W-1:0] pin_query_entry;
  logic pin_query_zero;
  logic pins_all_zero;
  logic lookup_idle;
  logic lookup_poison_busy;
  logic repair_valid;
  logic [SA_ENTRY_W-1:0] repair_entry;
  logic repair_done;
  logic lookup_error_valid;
  logic [SA_IDX_W-1:0] lookup_error_sa;
  logic lookup_scrub_ready;
  logic lookup_scrub_done;
  scrub_result_t lookup_scrub_result;
  logic lookup_inject_applied;
  logic store_scrub_ready;
  logic store_scrub_result_valid;
  scrub_result_t store_scrub_result;
  logic store_inject_applied;
  logic lookup_stop;
  logic engine_done_valid;
  logic engine_done_ready;
  job_done_t engine_done;

  // Store
  logic install_valid;
  logic install_ready;
  logic [SA_ENTRY_W-1:0] install_entry;
  sa_params_t install_params;
  sa_state_word_t install_word;
  logic install_state_only;
  sa_keys_t install_keys;
  sa_auth_t install_auth;
  logic state_read_valid;
  logic state_read_ready;
  logic [SA_ENTRY_W-1:0] state_read_entry;
  logic state_result_valid;
  sa_state_word_t state_result;
  logic state_result_error;
  logic window_write_valid;
  logic window_write_ready;
  logic [WINDOW_ADDR_W-1:0] window_write_addr;
  logic [AXI_DATA_W-1:0] window_write_data;
  logic window_read_valid;
  logic window_read_ready;
  logic [WINDOW_ADDR_W-1:0] window_read_addr;
  logic window_result_valid;
  logic [AXI_DATA_W-1:0] window_result;
  logic window_result_error;
  logic store_error_valid;
  logic victim_inject_applied;
  logic [VICTIM_W+2:0] victim_scrub_word;
  scrub_count_t victim_scrub_count;
  logic victim_scrub_double;
  logic [SA_ENTRY_W-1:0] store_error_entry;

  // Key engine
  logic key_loaded;
  logic key_zeroize;
  logic unwrap_block_valid;
  logic [127:0] unwrap_block;
  // A build without the PKA leaves the unwrap ports of the key engine and of this unit idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic unwrap_block_ready;
  logic unwrap_block_done;
  logic [127:0] unwrap_block_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic key_request_valid;
  logic key_request_ready;
  logic key_request_seal;
  logic [SA_IDX_W-1:0] key_request_index;
  key_size_e key_request_key_size;
  auth_e key_request_auth;
  logic [KEY_BLOB_W-1:0] key_request_blob;
  logic key_result_valid;
  logic key_result_ok;
  logic [KEY_BLOB_W-1:0] key_result_blob;
  sa_keys_t key_result_keys;
  sa_auth_t key_result_auth;

  // HMAC states for sa_add on the hash cluster
  logic hmac_request_valid;
  logic hmac_request_ready;
  auth_e hmac_request_auth;
  logic [AUTH_STATE_W-1:0] hmac_request_key;
  logic hmac_result_valid;
  logic [AUTH_STATE_W-1:0] hmac_result_inner;
  logic [AUTH_STATE_W-1:0] hmac_result_outer;

  // Ports
  logic error_valid;
  logic error_ready;
  err_event_t error;
  logic done_valid;
  logic done_ready;
  job_done_t done;

  // The lookup decides in the cycle it takes a request, so its ready only moves the read
  // side of a two-entry queue, and the entries are loaded on the scheduler's valid alone
  logic req_alive_q;
  logic req_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_alive_q <= 1'b0;
    end else begin
      req_alive_q <= 1'b1;
    end
  end

  assign sa_sched_req_ready = req_queue_ready && req_alive_q;

  arr_fifo #(
      .T    (sa_req_t),
      .DEPTH(2)
  ) req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_sa_req_valid && req_alive_q),
      .in_ready (req_queue_ready),
      .in_data  (sched_sa_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  arr_sa_lookup lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .stop           (lookup_stop),
      .hit_valid      (lookup_hit_valid),
      .hit_ready      (lookup_hit_ready),
      .hit            (lookup_hit),
      .done_valid     (lookup_done_valid),
      .done_ready     (lookup_done_ready),
      .done           (lookup_done),
      .unpin_valid    (esp_sa_unpin_valid),
      .unpin_entry    (esp_sa_unpin_entry),
      .miss_valid     (miss_valid),
      .miss           (miss),
      .complete_valid (complete_valid),
      .complete_id    (complete_id),
      .complete_replay(complete_replay),
      .tag_write_valid(tag_write_valid),
      .tag_write_entry(tag_write_entry),
      .tag_write_tag  (tag_write_tag),
      .tag_cipher     (CIPHER_CODE_W'(install_params.cipher)),
      .poison_valid   (poison_valid),
      .poison_ready   (poison_ready),
      .poison_index   (poison_index),
      .poison_value   (poison_value),
      .pin_query_entry(pin_query_entry),
      .pin_query_zero (pin_query_zero),
      .pins_all_zero  (pins_all_zero),
      .idle           (lookup_idle),
      .poison_busy    (lookup_poison_busy),
      .repair_valid   (repair_valid),
      .repair_entry   (repair_entry),
      .repair_done    (repair_done),
      .error_valid    (lookup_error_valid),
      .error_sa       (lookup_error_sa),
      .scrub_ready    (lookup_scrub_ready),
      .scrub_valid    (err_sa_scrub_valid && store_scrub_ready),
      .scrub_entry    (err_sa_scrub_addr[SA_ENTRY_W-1:0]),
      .scrub_done     (lookup_scrub_done),
      .scrub_taken    (!store_scrub_result_valid),
      .scrub_result   (lookup_scrub_result),
      .inject_valid   (err_sa_inject_valid),
      .inject_memory  (err_sa_inject_memory),
      .inject         (err_sa_inject),
      .inject_applied (lookup_inject_applied)
  );

  arr_sa_fill #(
      .CHACHA_EN(CHACHA_EN)
  ) fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .table_base            (host_sa_table_base),
      .miss_valid            (miss_valid),
      .miss                  (miss),
      .complete_valid        (complete_valid),
      .complete_id           (complete_id),
      .complete_replay       (complete_replay),
      .tag_write_valid       (tag_write_valid),
      .tag_write_entry       (tag_write_entry),
      .tag_write_tag         (tag_write_tag),
      .poison_valid          (poison_valid),
      .poison_ready          (poison_ready),
      .poison_index          (poison_index),
      .poison_value          (poison_value),
      .pin_query_entry       (pin_query_entry),
      .pin_query_zero        (pin_query_zero),
      .pins_all_zero         (pins_all_zero),
      .lookup_idle           (lookup_idle),
      .lookup_poison_busy    (lookup_poison_busy),
      .repair_valid          (repair_valid),
      .repair_entry          (repair_entry),
      .repair_done           (repair_done),
      .lookup_error_valid    (lookup_error_valid),
      .lookup_error_sa       (lookup_error_sa),
      .install_valid         (install_valid),
      .install_ready         (install_ready),
      .install_entry         (install_entry),
      .install_params        (install_params),
      .install_word          (install_word),
      .install_keys          (install_keys),
      .install_auth          (install_auth),
      .install_state_only    (install_state_only),
      .state_read_valid      (state_read_valid),
      .state_read_ready      (state_read_ready),
      .state_read_entry      (state_read_entry),
      .state_result_valid    (state_result_valid),
      .state_result          (state_result),
      .state_result_error    (state_result_error),
      .window_write_valid    (window_write_valid),
      .window_write_ready    (window_write_ready),
      .window_write_addr     (window_write_addr),
      .window_write_data     (window_write_data),
      .window_read_valid     (window_read_valid),
      .window_read_ready     (window_read_ready),
      .window_read_addr      (window_read_addr),
      .window_result_valid   (window_result_valid),
      .window_result         (window_result),
      .window_result_error   (window_result_error),
      .store_error_valid     (store_error_valid),
      .store_error_entry     (store_error_entry),
      .key_loaded            (key_loaded),
      .key_request_valid     (key_request_valid),
      .key_request_ready     (key_request_ready),
      .key_request_seal      (key_request_seal),
      .key_request_index     (key_request_index),
      .key_request_key_size  (key_request_key_size),
      .key_request_auth      (key_request_auth),
      .key_request_blob      (key_request_blob),
      .key_result_valid      (key_result_valid),
      .key_result_ok         (key_result_ok),
      .key_result_blob       (key_result_blob),
      .key_result_keys       (key_result_keys),
      .key_result_auth       (key_result_auth),
      .key_zeroize           (key_zeroize),
      .zeroize               (host_sa_zeroize),
      .zeroize_busy          (sa_host_zeroize_busy),
      .lookup_stop           (lookup_stop),
      .error_valid           (error_valid),
      .error_ready           (error_ready),
      .error                 (error),
      .done_valid            (engine_done_valid),
      .done_ready            (engine_done_ready),
      .done                  (engine_done),
      .scrub_valid           (err_sa_scrub_valid && sa_err_scrub_ready),
      .scrub_word            (err_sa_scrub_addr[VICTIM_W+2:0]),
      .scrub_done            (sa_err_victim_result_valid),
      .scrub_done_word       (victim_scrub_word),
      .scrub_count           (victim_scrub_count),
      .scrub_double          (victim_scrub_double),
      .inject_valid          (err_sa_inject_valid && err_sa_inject_memory == MEM_VICTIM),
      .inject                (err_sa_inject),
      .inject_applied        (victim_inject_applied),
      .sa_dma_rd_cmd_valid   (sa_dma_rd_cmd_valid),
      .dma_sa_rd_cmd_ready   (dma_sa_rd_cmd_ready),
      .sa_dma_rd_cmd         (sa_dma_rd_cmd),
      .dma_sa_rd_data_valid  (dma_sa_rd_data_valid),
      .sa_dma_rd_data_ready  (sa_dma_rd_data_ready),
      .dma_sa_rd_data        (dma_sa_rd_data),
      .sa_dma_wr_cmd_valid   (sa_dma_wr_cmd_valid),
      .dma_sa_wr_cmd_ready   (dma_sa_wr_cmd_ready),
      .sa_dma_wr_cmd         (sa_dma_wr_cmd),
      .sa_dma_wr_data_valid  (sa_dma_wr_data_valid),
      .dma_sa_wr_data_ready  (dma_sa_wr_data_ready),
      .sa_dma_wr_data        (sa_dma_wr_data),
      .dma_sa_wr_resp_valid  (dma_sa_wr_resp_valid),
      .sa_dma_wr_resp_ready  (sa_dma_wr_resp_ready),
      .dma_sa_wr_resp        (dma_sa_wr_resp),
      .sa_dma_mark_cmd_valid (sa_dma_mark_cmd_valid),
      .dma_sa_mark_cmd_ready (dma_sa_mark_cmd_ready),
      .sa_dma_mark_cmd       (sa_dma_mark_cmd),
      .sa_dma_mark_data_valid(sa_dma_mark_data_valid),
      .dma_sa_mark_data_ready(dma_sa_mark_data_ready),
      .sa_dma_mark_data      (sa_dma_mark_data),
      .dma_sa_mark_resp_valid(dma_sa_mark_resp_valid),
      .sa_dma_mark_resp_ready(sa_dma_mark_resp_ready),
      .dma_sa_mark_resp      (dma_sa_mark_resp)
  );

  arr_sa_store store (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .esp_sa_state_rd_valid (esp_sa_state_rd_valid),
      .esp_sa_state_rd_entry (esp_sa_state_rd_entry),
      .sa_esp_state_rd_valid (sa_esp_state_rd_valid),
      .sa_esp_params         (sa_esp_params),
      .sa_esp_state          (sa_esp_state),
      .esp_sa_state_wr_valid (esp_sa_state_wr_valid),
      .esp_sa_state_wr_entry (esp_sa_state_wr_entry),
      .esp_sa_state_wr       (esp_sa_state_wr),
      .sa_esp_window         (sa_esp_window),
      .esp_sa_window_wr_valid(esp_sa_window_wr_valid),
      .esp_sa_window_wr      (esp_sa_window_wr),
      .esp_sa_key_rd_valid   (esp_sa_key_rd_valid),
      .esp_sa_key_rd_entry   (esp_sa_key_rd_entry),
      .sa_esp_key_valid      (sa_esp_key_valid),
      .sa_esp_keys           (sa_esp_keys),
      .esp_sa_auth_rd_valid  (esp_sa_auth_rd_valid),
      .esp_sa_auth_rd_entry  (esp_sa_auth_rd_entry),
      .sa_esp_auth_valid     (sa_esp_auth_valid),
      .sa_esp_auth           (sa_esp_auth),
      .sa_esp_auth_error     (sa_esp_auth_error),
      .sa_esp_key_error      (sa_esp_key_error),
      .install_valid         (install_valid),
      .install_ready         (install_ready),
      .install_entry         (install_entry),
      .install_params        (install_params),
      .install_word          (install_word),
      .install_keys          (install_keys),
      .install_auth          (install_auth),
      .install_state_only    (install_state_only),
      .state_read_valid      (state_read_valid),
      .state_read_ready      (state_read_ready),
      .state_read_entry      (state_read_entry),
      .state_result_valid    (state_result_valid),
      .state_result          (state_result),
      .state_result_error    (state_result_error),
      .window_write_valid    (window_write_valid),
      .window_write_ready    (window_write_ready),
      .window_write_addr     (window_write_addr),
      .window_write_data     (window_write_data),
      .window_read_valid     (window_read_valid),
      .window_read_ready     (window_read_ready),
      .window_read_addr      (window_read_addr),
      .window_result_valid   (window_result_valid),
      .window_result         (window_result),
      .window_result_error   (window_result_error),
      .store_error_valid     (store_error_valid),
      .store_error_entry     (store_error_entry),
      .sa_esp_state_error    (sa_esp_state_error),
      .scrub_enable          (!lookup_stop),
      .scrub_ready           (store_scrub_ready),
      .scrub_valid           (err_sa_scrub_valid && lookup_scrub_ready),
      .scrub_entry           (err_sa_scrub_addr[SA_ENTRY_W-1:0]),
      .scrub_result_valid    (store_scrub_result_valid),
      .scrub_result          (store_scrub_result),
      .inject_valid          (err_sa_inject_valid),
      .inject_memory         (err_sa_inject_memory),
      .inject                (err_sa_inject),
      .inject_applied        (store_inject_applied)
  );

  arr_sa_keys keys (
      .clk               (clk),
      .rst_n             (rst_n),
      .load              (host_sa_key_load && device_key_valid),
      .device_key        (device_key),
      .zeroize           (key_zeroize),
      .key_loaded        (key_loaded),
      .request_valid     (key_request_valid),
      .request_ready     (key_request_ready),
      .request_seal      (key_request_seal),
      .request_index     (key_request_index),
      .request_key_size  (key_request_key_size),
      .request_auth      (key_request_auth),
      .request_blob      (key_request_blob),
      .result_valid      (key_result_valid),
      .result_ok         (key_result_ok),
      .result_blob       (key_result_blob),
      .result_keys       (key_result_keys),
      .result_auth       (key_result_auth),
      .hmac_request_valid(hmac_request_valid),
      .hmac_request_ready(hmac_request_ready),
      .hmac_request_auth (hmac_request_auth),
      .hmac_request_key  (hmac_request_key),
      .hmac_result_valid (hmac_result_valid),
      .hmac_result_inner (hmac_result_inner),
      .hmac_result_outer (hmac_result_outer),
      .unwrap_block_valid(unwrap_block_valid),
      .unwrap_block_ready(unwrap_block_ready),
      .unwrap_block      (unwrap_block),
      .unwrap_block_done (unwrap_block_done),
      .unwrap_block_out  (unwrap_block_out)
  );

  // PKA key unwrap on the key engine's AES core
  if (PKA_EN) begin : g_unwrap
    arr_sa_unwrap unwrap (
        .clk       (clk),
        .rst_n     (rst_n),
        .key_loaded(key_loaded),
        .req_valid (pka_sa_unwrap_req_valid),
        .req_ready (sa_pka_unwrap_req_ready),
        .req       (pka_sa_unwrap_req),
        .rsp_valid (sa_pka_unwrap_rsp_valid),
        .rsp_ready (pka_sa_unwrap_rsp_ready),
        .rsp       (sa_pka_unwrap_rsp),
        .aes_valid (unwrap_block_valid),
        .aes_ready (unwrap_block_ready),
        .aes_block (unwrap_block),
        .aes_done  (unwrap_block_done),
        .aes_out   (unwrap_block_out)
    );
  end else begin : g_no_unwrap
    assign sa_pka_unwrap_req_ready = 1'b0;
    assign sa_pka_unwrap_rsp_valid = 1'b0;
    assign sa_pka_unwrap_rsp = '0;
    assign unwrap_block_valid = 1'b0;
    assign unwrap_block = '0;
  end

  // A result is taken at once. One left over by a zeroize is dropped, and a new request can
  // only start once the requester is idle again.
  arr_sa_hmac hmac (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_hmac_request_valid(hmac_request_valid),
      .hmac_engine_request_ready(hmac_request_ready),
      .engine_hmac_request_auth (hmac_request_auth),
      .engine_hmac_request_key  (hmac_request_key),
      .hmac_engine_result_valid (hmac_result_valid),
      .engine_hmac_result_ready (1'b1),
      .hmac_engine_result_inner (hmac_result_inner),
      .hmac_engine_result_outer (hmac_result_outer),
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

  assign sa_err_victim_result = '{
          memory: MEM_VICTIM,
          addr: SCRUB_ADDR_W'(victim_scrub_word),
          corrected: victim_scrub_count,
          uncorrectable: victim_scrub_double
      };

  assign sa_host_key_loaded = key_loaded;

  // Engine completions go first; lookup failures are rare and never starve it
  assign done_valid = engine_done_valid || lookup_done_valid;
  assign done = engine_done_valid ? engine_done : lookup_done;
  assign engine_done_ready = done_ready;
  assign lookup_done_ready = done_ready && !engine_done_valid;

  // Port slices
  arr_reg_slice #(
      .T(sa_hit_t)
  ) hit_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_hit_valid),
      .in_ready (lookup_hit_ready),
      .in_data  (lookup_hit),
      .out_valid(sa_esp_hit_valid),
      .out_ready(esp_sa_hit_ready),
      .out_data (sa_esp_hit)
  );

  arr_reg_slice #(
      .T(job_done_t)
  ) done_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (done_ready),
      .in_data  (done),
      .out_valid(sa_sched_done_valid),
      .out_ready(sched_sa_done_ready),
      .out_data (sa_sched_done)
  );

  // Scrub results of the store and the lookup share the port, the store first
  assign sa_err_scrub_ready = store_scrub_ready && lookup_scrub_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_err_scrub_result_valid <= 1'b0;
      sa_err_inject_applied <= 1'b0;
    end else begin
      sa_err_scrub_result_valid <= store_scrub_result_valid || lookup_scrub_done;
      sa_err_inject_applied <= store_inject_applied || lookup_inject_applied ||
                               victim_inject_applied;
    end
  end

  always_ff @(posedge clk) begin
    if (store_scrub_result_valid || lookup_scrub_done) begin
      sa_err_scrub_result <= store_scrub_result_valid ? store_scrub_result : lookup_scrub_result;
    end
  end

  // The error port has no ready, so events leave one per cycle from a flop
  assign error_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_host_err_valid <= 1'b0;
    end else begin
      sa_host_err_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      sa_host_err <= error;
    end
  end

endmodule
