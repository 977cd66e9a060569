// Arrowroot-CAE top level. Units talk over valid/ready streams defined in arr_pkg,
// the DMA owns the one AXI4 manager, and every AXI channel leaves through a register
// slice. A register command can hold the core in reset while the DMA front end and the
// register port stay up, so accepted bursts finish cleanly before the core restarts.
module arr_top
  import arr_pkg::*;
  import arr_drbg_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS = 256,
    // PKA_EN=0 leaves out the PKA and its key unwrap server, and the pk_* opcodes then
    // complete with malformed descriptor
    parameter bit PKA_EN = 1'b1,
    // CHACHA_EN=0 leaves out the ChaCha20-Poly1305 lane and its framers, and sa_add refuses
    // ChaCha20-Poly1305 SAs
    parameter bit CHACHA_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Memory port
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Entropy source
    input  logic       entropy_valid,
    output logic       entropy_ready,
    input  logic [7:0] entropy_data,

    // Device key
    input logic [255:0] device_key,
    input logic         device_key_valid
);

  // Resets
  logic rst_n_sync;
  logic core_rst_n_raw;
  logic core_rst_n;
  logic host_core_reset;
  logic host_core_reset_d1;
  logic dma_host_idle;

  arr_reset_sync block_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // The soft reset clears the core a cycle after the DMA front end sees host_core_reset, so
  // the front end already masks its intakes from a flop when the core's flops clear
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      host_core_reset_d1 <= 1'b0;
    end else begin
      host_core_reset_d1 <= host_core_reset;
    end
  end

  assign core_rst_n_raw = rst_n_sync && !host_core_reset_d1;

  arr_reset_sync core_reset_sync (
      .clk      (clk),
      .rst_n_in (core_rst_n_raw),
      .rst_n_out(core_rst_n)
  );

  // DMA stream arrays. Streams of engines not in this build leave some bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_STREAMS-1:0] rd_cmd_valid;
  logic         [NUM_STREAMS-1:0] rd_cmd_ready;
  dma_cmd_t     [NUM_STREAMS-1:0] rd_cmd;
  logic         [NUM_STREAMS-1:0] rd_data_valid;
  logic         [NUM_STREAMS-1:0] rd_data_ready;
  dma_rd_beat_t [NUM_STREAMS-1:0] rd_data;
  logic         [NUM_STREAMS-1:0] wr_cmd_valid;
  logic         [NUM_STREAMS-1:0] wr_cmd_ready;
  dma_cmd_t     [NUM_STREAMS-1:0] wr_cmd;
  logic         [NUM_STREAMS-1:0] wr_data_valid;
  logic         [NUM_STREAMS-1:0] wr_data_ready;
  dma_wr_beat_t [NUM_STREAMS-1:0] wr_data;
  logic         [NUM_STREAMS-1:0] wr_resp_valid;
  logic         [NUM_STREAMS-1:0] wr_resp_ready;
  dma_wr_resp_t [NUM_STREAMS-1:0] wr_resp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit links
  logic host_sched_desc_valid;
  logic sched_host_desc_ready;
  fetch_desc_t host_sched_desc;
  logic sched_host_retire_valid;
  retire_t sched_host_retire;
  logic host_sched_ring_clear_valid;
  logic [RING_W-1:0] host_sched_ring_clear_ring;

  logic [ADDR_W-1:0] host_sa_table_base;
  logic host_sa_key_load;
  logic host_sa_zeroize;
  logic sa_host_key_loaded;
  logic sa_host_zeroize_busy;

  logic sched_sa_req_valid;
  logic sa_sched_req_ready;
  sa_req_t sched_sa_req;

  logic sched_drbg_job_valid;
  logic drbg_sched_job_ready;
  drbg_job_t sched_drbg_job;

  logic host_drbg_cmd_valid;
  drbg_cmd_e host_drbg_cmd;
  logic host_drbg_extra_valid;
  logic [EXTRA_BYTES*8-1:0] host_drbg_extra;
  logic [RCT_CUTOFF_W-1:0] host_drbg_rct_cutoff;
  logic [APT_CUTOFF_W-1:0] host_drbg_apt_cutoff;
  logic [RESEED_INTERVAL_W-1:0] host_drbg_reseed_interval;
  logic drbg_host_instantiated;
  logic drbg_host_health_failed;
  logic drbg_host_busy;

  logic drbg_rand_valid;
  rand_word_t drbg_rand_word;
  logic rand_drbg_ready;

  // Random-word consumers: the PKA and the CBC IVs of the ESP engine's HMAC framer
  localparam int unsigned RAND_PKA = 0;
  localparam int unsigned RAND_CBC_IV = 1;
  localparam int unsigned NUM_RAND_CONSUMERS = 2;
  logic [NUM_RAND_CONSUMERS-1:0] rand_consumer_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RAND_CONSUMERS-1:0] rand_consumer_valid;
  rand_word_t [NUM_RAND_CONSUMERS-1:0] rand_consumer_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // A build without the PKA leaves its job and unwrap links idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic sched_pka_job_valid;
  pka_job_t sched_pka_job;
  logic sa_pka_unwrap_req_ready;
  logic sa_pka_unwrap_rsp_valid;
  arr_sa_pkg::unwrap_out_t sa_pka_unwrap_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pka_sched_job_ready;
  logic pka_sa_unwrap_req_valid;
  arr_sa_pkg::unwrap_in_t pka_sa_unwrap_req;
  logic pka_sa_unwrap_rsp_ready;

  logic sched_esp_job_valid;
  logic [JOB_W-1:0] sched_esp_job_id;
  esp_job_t sched_esp_job;

  logic [NUM_DONE_SRC-1:0] engine_sched_done_valid;
  logic [NUM_DONE_SRC-1:0] sched_engine_done_ready;
  job_done_t [NUM_DONE_SRC-1:0] engine_sched_done;

  logic sa_esp_hit_valid;
  logic esp_sa_hit_ready;
  sa_hit_t sa_esp_hit;

  logic esp_sa_state_rd_valid;
  logic [SA_ENTRY_W-1:0] esp_sa_state_rd_entry;
  logic sa_esp_state_rd_valid;
  sa_params_t sa_esp_params;
  sa_state_t sa_esp_state;
  logic esp_sa_state_wr_valid;
  logic [SA_ENTRY_W-1:0] esp_sa_state_wr_entry;
  sa_state_t esp_sa_state_wr;
  sa_window_t sa_esp_window;
  logic esp_sa_window_wr_valid;
  sa_window_t esp_sa_window_wr;

  logic [NUM_LANES-1:0] esp_sa_key_rd_valid;
  logic [NUM_LANES-1:0][SA_ENTRY_W-1:0] esp_sa_key_rd_entry;
  logic [NUM_LANES-1:0] sa_esp_key_valid;
  sa_keys_t [NUM_LANES-1:0] sa_esp_keys;
  logic [NUM_LANES-1:0] sa_esp_key_error;

  // HMAC states of cached SAs
  logic esp_sa_auth_rd_valid;
  logic [SA_ENTRY_W-1:0] esp_sa_auth_rd_entry;
  logic sa_esp_auth_valid;
  sa_auth_t sa_esp_auth;
  logic sa_esp_auth_error;

  logic esp_sa_unpin_valid;
  logic [SA_ENTRY_W-1:0] esp_sa_unpin_entry;

  logic esp_host_sa_irq_valid;
  logic host_esp_sa_irq_ready;
  logic [SA_IDX_W-1:0] esp_host_sa_irq_sa;

  logic [NUM_LANES-1:0] esp_lane_valid;
  logic [NUM_LANES-1:0] lane_esp_ready;
  lane_in_t [NUM_LANES-1:0] esp_lane_block;
  logic [NUM_LANES-1:0] lane_esp_valid;
  logic [NUM_LANES-1:0] esp_lane_ready;
  lane_out_t [NUM_LANES-1:0] lane_esp_block;
  logic [NUM_LANES-1:0] esp_lane_hmac_valid;
  lane_in_t esp_lane_hmac_block;
  logic [NUM_LANES-1:0] lane_esp_hmac_valid;
  lane_out_t [NUM_LANES-1:0] lane_esp_hmac_block;


  // Hash cluster
  logic esp_hash_open_valid;
  arr_hash_pkg::hash_open_t esp_hash_open;
  logic lane_hash_chunk_valid;
  arr_hash_pkg::hash_chunk_t lane_hash_chunk;
  logic esp_hash_result_ready;
  logic hash_esp_open_ready;
  logic [arr_hash_pkg::CONTEXT_W-1:0] hash_esp_open_context;
  logic hash_lane_chunk_ready;
  logic [arr_hash_pkg::NUM_CONTEXTS-1:0] hash_lane_room;
  logic hash_esp_result_valid;
  arr_hash_pkg::hash_result_t hash_esp_result;
  // Busy flags are read by the testbench probe only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [arr_hash_pkg::NUM_CORES-1:0] hash_core_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sa_hash_open_valid;
  logic hash_sa_open_ready;
  logic [arr_hash_pkg::CONTEXT_W-1:0] hash_sa_open_context;
  arr_hash_pkg::hash_alg_e sa_hash_open_alg;
  logic sa_hash_chunk_valid;
  logic hash_sa_chunk_ready;
  arr_hash_pkg::hash_chunk_t sa_hash_chunk;
  logic hash_sa_result_valid;
  logic sa_hash_result_ready;
  arr_hash_pkg::hash_result_t hash_sa_result;

  logic esp_chacha_valid;
  logic chacha_esp_ready;
  arr_chacha_pkg::chacha_lane_in_t esp_chacha_block;
  logic chacha_esp_valid;
  logic esp_chacha_ready;
  lane_out_t chacha_esp_block;

  logic [NUM_ERR_SRC-1:0] unit_host_err_valid;
  err_event_t [NUM_ERR_SRC-1:0] unit_host_err;

  // Error manager
  logic host_err_reg_req_valid;
  logic [AXIL_ADDR_W-1:0] host_err_reg_req_addr;
  logic [AXIL_DATA_W-1:0] err_host_reg_read_data;
  logic host_err_reg_write_valid;
  logic [AXIL_ADDR_W-1:0] host_err_reg_write_addr;
  logic [AXIL_DATA_W-1:0] host_err_reg_write_data;
  logic sched_err_done_valid;
  status_e sched_err_done_status;
  logic sched_err_scrub_ready;
  logic err_sched_scrub_valid;
  logic [SCRUB_ADDR_W-1:0] err_sched_scrub_addr;
  logic sched_err_scrub_result_valid;
  scrub_result_t sched_err_scrub_result;
  logic err_sched_inject_info_valid;
  logic err_sched_inject_result_valid;
  logic err_sched_inject_link_valid;
  ecc_inject_t err_sched_inject;
  logic sched_err_inject_applied;
  logic err_dma_wdog_tick;
  logic [WDOG_LIMIT_W-1:0] err_dma_wdog_limit;
  logic dma_err_timeout_valid;
  logic [JOB_W-1:0] dma_err_timeout_job;
  logic err_sched_timeout_valid;
  logic [JOB_W-1:0] err_sched_timeout_job;
  logic err_sched_wdog_tick;
  logic [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] err_sched_wdog_limit;
  logic sched_err_engine_timeout_valid;
  logic sched_err_timeout_report_valid;
  err_event_t sched_err_timeout_report;
  logic [JOB_W:0] sched_err_wdog_held;
  logic sched_err_fault_report_valid;
  err_event_t sched_err_fault_report;
  logic sched_err_halt_valid;
  logic [RING_W-1:0] sched_err_halt_ring;
  logic sched_err_halt_lost_info;
  logic sched_host_slot_valid;
  logic [RING_W-1:0] sched_host_slot_ring;
  logic sched_host_slot_release;
  logic sa_err_scrub_ready;
  logic err_sa_scrub_valid;
  logic [SCRUB_ADDR_W-1:0] err_sa_scrub_addr;
  logic sa_err_scrub_result_valid;
  scrub_result_t sa_err_scrub_result;
  logic sa_err_victim_result_valid;
  scrub_result_t sa_err_victim_result;
  logic err_sa_inject_valid;
  ecc_memory_e err_sa_inject_memory;
  ecc_inject_t err_sa_inject;
  logic sa_err_inject_applied;
  logic sa_esp_state_error;

  // DMA-side AXI channels, before the port slices
  logic dma_aw_valid;
  logic dma_aw_ready;
  axi_ax_t dma_aw;
  logic dma_w_valid;
  logic dma_w_ready;
  axi_w_t dma_w;
  logic dma_b_valid;
  logic dma_b_ready;
  axi_b_t dma_b;
  logic dma_ar_valid;
  logic dma_ar_ready;
  axi_ax_t dma_ar;
  logic dma_r_valid;
  logic dma_r_ready;
  axi_r_t dma_r;

  // Host and ring interface
  // CONFIG reports the engines present
  arr_host #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS),
      .PKA_EN   (PKA_EN),
      .CHACHA_EN(CHACHA_EN)
  ) host (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .core_rst_n                 (core_rst_n),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .host_core_reset            (host_core_reset),
      .dma_host_idle              (dma_host_idle),
      .host_dma_rd_cmd_valid      (rd_cmd_valid[STREAM_DESC]),
      .dma_host_rd_cmd_ready      (rd_cmd_ready[STREAM_DESC]),
      .host_dma_rd_cmd            (rd_cmd[STREAM_DESC]),
      .dma_host_rd_data_valid     (rd_data_valid[STREAM_DESC]),
      .host_dma_rd_data_ready     (rd_data_ready[STREAM_DESC]),
      .dma_host_rd_data           (rd_data[STREAM_DESC]),
      .host_dma_wr_cmd_valid      (wr_cmd_valid[STREAM_MSG]),
      .dma_host_wr_cmd_ready      (wr_cmd_ready[STREAM_MSG]),
      .host_dma_wr_cmd            (wr_cmd[STREAM_MSG]),
      .host_dma_wr_data_valid     (wr_data_valid[STREAM_MSG]),
      .dma_host_wr_data_ready     (wr_data_ready[STREAM_MSG]),
      .host_dma_wr_data           (wr_data[STREAM_MSG]),
      .dma_host_wr_resp_valid     (wr_resp_valid[STREAM_MSG]),
      .host_dma_wr_resp_ready     (wr_resp_ready[STREAM_MSG]),
      .dma_host_wr_resp           (wr_resp[STREAM_MSG]),
      .host_sched_desc_valid      (host_sched_desc_valid),
      .sched_host_desc_ready      (sched_host_desc_ready),
      .host_sched_desc            (host_sched_desc),
      .sched_host_retire_valid    (sched_host_retire_valid),
      .sched_host_retire          (sched_host_retire),
      .host_sched_ring_clear_valid(host_sched_ring_clear_valid),
      .host_sched_ring_clear_ring (host_sched_ring_clear_ring),
      .sched_host_slot_valid      (sched_host_slot_valid),
      .sched_host_slot_ring       (sched_host_slot_ring),
      .sched_host_slot_release    (sched_host_slot_release),
      .host_sa_table_base         (host_sa_table_base),
      .host_sa_key_load           (host_sa_key_load),
      .host_sa_zeroize            (host_sa_zeroize),
      .sa_host_key_loaded         (sa_host_key_loaded),
      .sa_host_zeroize_busy       (sa_host_zeroize_busy),
      .host_drbg_cmd_valid        (host_drbg_cmd_valid),
      .host_drbg_cmd              (host_drbg_cmd),
      .host_drbg_extra_valid      (host_drbg_extra_valid),
      .host_drbg_extra            (host_drbg_extra),
      .host_drbg_rct_cutoff       (host_drbg_rct_cutoff),
      .host_drbg_apt_cutoff       (host_drbg_apt_cutoff),
      .host_drbg_reseed_interval  (host_drbg_reseed_interval),
      .drbg_host_instantiated     (drbg_host_instantiated),
      .drbg_host_health_failed    (drbg_host_health_failed),
      .drbg_host_busy             (drbg_host_busy),
      .esp_host_sa_irq_valid      (esp_host_sa_irq_valid),
      .host_esp_sa_irq_ready      (host_esp_sa_irq_ready),
      .esp_host_sa_irq_sa         (esp_host_sa_irq_sa),
      .unit_host_err_valid        (unit_host_err_valid),
      .unit_host_err              (unit_host_err),
      .host_err_reg_req_valid     (host_err_reg_req_valid),
      .host_err_reg_req_addr      (host_err_reg_req_addr),
      .err_host_reg_read_data     (err_host_reg_read_data),
      .host_err_reg_write_valid   (host_err_reg_write_valid),
      .host_err_reg_write_addr    (host_err_reg_write_addr),
      .host_err_reg_write_data    (host_err_reg_write_data)
  );

  // Job scheduler
  arr_sched #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS),
      .PKA_EN   (PKA_EN)
  ) sched (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .host_sched_desc_valid      (host_sched_desc_valid),
      .sched_host_desc_ready      (sched_host_desc_ready),
      .host_sched_desc            (host_sched_desc),
      .sched_host_retire_valid    (sched_host_retire_valid),
      .sched_host_retire          (sched_host_retire),
      .host_sched_ring_clear_valid(host_sched_ring_clear_valid),
      .host_sched_ring_clear_ring (host_sched_ring_clear_ring),
      .sched_sa_req_valid         (sched_sa_req_valid),
      .sa_sched_req_ready         (sa_sched_req_ready),
      .sched_sa_req               (sched_sa_req),
      .sched_esp_job_valid        (sched_esp_job_valid),
      .sched_esp_job_id           (sched_esp_job_id),
      .sched_esp_job              (sched_esp_job),
      .sched_pka_job_valid        (sched_pka_job_valid),
      .pka_sched_job_ready        (pka_sched_job_ready),
      .sched_pka_job              (sched_pka_job),
      .sched_drbg_job_valid       (sched_drbg_job_valid),
      .drbg_sched_job_ready       (drbg_sched_job_ready),
      .sched_drbg_job             (sched_drbg_job),
      .engine_sched_done_valid    (engine_sched_done_valid),
      .sched_engine_done_ready    (sched_engine_done_ready),
      .engine_sched_done          (engine_sched_done),
      .sched_dma_wr_cmd_valid     (wr_cmd_valid[STREAM_CQ]),
      .dma_sched_wr_cmd_ready     (wr_cmd_ready[STREAM_CQ]),
      .sched_dma_wr_cmd           (wr_cmd[STREAM_CQ]),
      .sched_dma_wr_data_valid    (wr_data_valid[STREAM_CQ]),
      .dma_sched_wr_data_ready    (wr_data_ready[STREAM_CQ]),
      .sched_dma_wr_data          (wr_data[STREAM_CQ]),
      .dma_sched_wr_resp_valid    (wr_resp_valid[STREAM_CQ]),
      .sched_dma_wr_resp_ready    (wr_resp_ready[STREAM_CQ]),
      .dma_sched_wr_resp          (wr_resp[STREAM_CQ]),
      .sched_host_err_valid       (unit_host_err_valid[ERR_SRC_SCHED]),
      .sched_host_err             (unit_host_err[ERR_SRC_SCHED]),
      .sched_err_done_valid       (sched_err_done_valid),
      .sched_err_done_status      (sched_err_done_status),
      .sched_err_scrub_ready      (sched_err_scrub_ready),
      .err_sched_scrub_valid      (err_sched_scrub_valid),
      .err_sched_scrub_addr       (err_sched_scrub_addr),
      .sched_err_scrub_result_valid(sched_err_scrub_result_valid),
      .sched_err_scrub_result     (sched_err_scrub_result),
      .err_sched_inject_info_valid(err_sched_inject_info_valid),
      .err_sched_inject_result_valid(err_sched_inject_result_valid),
      .err_sched_inject_link_valid  (err_sched_inject_link_valid),
      .err_sched_inject           (err_sched_inject),
      .sched_err_inject_applied   (sched_err_inject_applied),
      .err_sched_timeout_valid    (err_sched_timeout_valid),
      .err_sched_timeout_job      (err_sched_timeout_job),
      .sa_sched_hit_valid         (sa_esp_hit_valid && esp_sa_hit_ready),
      .sa_sched_hit_job           (sa_esp_hit.job),
      .err_sched_wdog_tick        (err_sched_wdog_tick),
      .err_sched_wdog_limit       (err_sched_wdog_limit),
      .sched_err_engine_timeout_valid(sched_err_engine_timeout_valid),
      .sched_err_timeout_report_valid(sched_err_timeout_report_valid),
      .sched_err_timeout_report   (sched_err_timeout_report),
      .sched_err_wdog_held        (sched_err_wdog_held),
      .sched_err_fault_report_valid(sched_err_fault_report_valid),
      .sched_err_fault_report     (sched_err_fault_report),
      .sched_err_halt_valid       (sched_err_halt_valid),
      .sched_err_halt_ring        (sched_err_halt_ring),
      .sched_err_halt_lost_info   (sched_err_halt_lost_info),
      .sched_host_slot_valid      (sched_host_slot_valid),
      .sched_host_slot_ring       (sched_host_slot_ring),
      .sched_host_slot_release    (sched_host_slot_release)
  );

  // Error manager
  arr_err #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS)
  ) err (
      .clk                          (clk),
      .rst_n                        (core_rst_n),
      .host_err_reg_req_valid       (host_err_reg_req_valid),
      .host_err_reg_req_addr        (host_err_reg_req_addr),
      .err_host_reg_read_data       (err_host_reg_read_data),
      .host_err_reg_write_valid     (host_err_reg_write_valid),
      .host_err_reg_write_addr      (host_err_reg_write_addr),
      .host_err_reg_write_data      (host_err_reg_write_data),
      .sched_err_done_valid         (sched_err_done_valid),
      .sched_err_done_status        (sched_err_done_status),
      .sched_err_scrub_ready        (sched_err_scrub_ready),
      .err_sched_scrub_valid        (err_sched_scrub_valid),
      .err_sched_scrub_addr         (err_sched_scrub_addr),
      .sched_err_scrub_result_valid (sched_err_scrub_result_valid),
      .sched_err_scrub_result       (sched_err_scrub_result),
      .err_sched_inject_info_valid  (err_sched_inject_info_valid),
      .err_sched_inject_result_valid(err_sched_inject_result_valid),
      .err_sched_inject_link_valid  (err_sched_inject_link_valid),
      .err_sched_inject             (err_sched_inject),
      .sched_err_inject_applied     (sched_err_inject_applied),
      .sa_err_scrub_ready           (sa_err_scrub_ready),
      .err_sa_scrub_valid           (err_sa_scrub_valid),
      .err_sa_scrub_addr            (err_sa_scrub_addr),
      .sa_err_scrub_result_valid    (sa_err_scrub_result_valid),
      .sa_err_scrub_result          (sa_err_scrub_result),
      .sa_err_victim_result_valid   (sa_err_victim_result_valid),
      .sa_err_victim_result         (sa_err_victim_result),
      .err_sa_inject_valid          (err_sa_inject_valid),
      .err_sa_inject_memory         (err_sa_inject_memory),
      .err_sa_inject                (err_sa_inject),
      .sa_err_inject_applied        (sa_err_inject_applied),
      .err_dma_wdog_tick            (err_dma_wdog_tick),
      .err_dma_wdog_limit           (err_dma_wdog_limit),
      .dma_err_timeout_valid        (dma_err_timeout_valid),
      .dma_err_timeout_job          (dma_err_timeout_job),
      .err_sched_timeout_valid      (err_sched_timeout_valid),
      .err_sched_timeout_job        (err_sched_timeout_job),
      .err_sched_wdog_tick          (err_sched_wdog_tick),
      .err_sched_wdog_limit         (err_sched_wdog_limit),
      .sched_err_engine_timeout_valid(sched_err_engine_timeout_valid),
      .sched_err_timeout_report_valid(sched_err_timeout_report_valid),
      .sched_err_timeout_report     (sched_err_timeout_report),
      .sched_err_wdog_held          (sched_err_wdog_held),
      .sched_err_fault_report_valid (sched_err_fault_report_valid),
      .sched_err_fault_report       (sched_err_fault_report),
      .sched_err_halt_valid         (sched_err_halt_valid),
      .sched_err_halt_ring          (sched_err_halt_ring),
      .sched_err_halt_lost_info     (sched_err_halt_lost_info),
      .host_err_ring_clear_valid    (host_sched_ring_clear_valid),
      .host_err_ring_clear_ring     (host_sched_ring_clear_ring),
      .err_host_err_valid           (unit_host_err_valid[ERR_SRC_ERR]),
      .err_host_err                 (unit_host_err[ERR_SRC_ERR])
  );

  // SA cache and key store
  arr_sa #(
      .PKA_EN   (PKA_EN),
      .CHACHA_EN(CHACHA_EN)
  ) sa (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .sched_sa_req_valid     (sched_sa_req_valid),
      .sa_sched_req_ready     (sa_sched_req_ready),
      .sched_sa_req           (sched_sa_req),
      .sa_esp_hit_valid       (sa_esp_hit_valid),
      .esp_sa_hit_ready       (esp_sa_hit_ready),
      .sa_esp_hit             (sa_esp_hit),
      .sa_sched_done_valid    (engine_sched_done_valid[DONE_SRC_SA]),
      .sched_sa_done_ready    (sched_engine_done_ready[DONE_SRC_SA]),
      .sa_sched_done          (engine_sched_done[DONE_SRC_SA]),
      .esp_sa_state_rd_valid  (esp_sa_state_rd_valid),
      .esp_sa_state_rd_entry  (esp_sa_state_rd_entry),
      .sa_esp_state_rd_valid  (sa_esp_state_rd_valid),
      .sa_esp_params          (sa_esp_params),
      .sa_esp_state           (sa_esp_state),
      .esp_sa_state_wr_valid  (esp_sa_state_wr_valid),
      .esp_sa_state_wr_entry  (esp_sa_state_wr_entry),
      .esp_sa_state_wr        (esp_sa_state_wr),
      .sa_esp_window          (sa_esp_window),
      .esp_sa_window_wr_valid (esp_sa_window_wr_valid),
      .esp_sa_window_wr       (esp_sa_window_wr),
      .esp_sa_key_rd_valid    (esp_sa_key_rd_valid),
      .esp_sa_key_rd_entry    (esp_sa_key_rd_entry),
      .sa_esp_key_valid       (sa_esp_key_valid),
      .sa_esp_keys            (sa_esp_keys),
      .esp_sa_auth_rd_valid   (esp_sa_auth_rd_valid),
      .esp_sa_auth_rd_entry   (esp_sa_auth_rd_entry),
      .sa_esp_auth_valid      (sa_esp_auth_valid),
      .sa_esp_auth            (sa_esp_auth),
      .sa_esp_auth_error      (sa_esp_auth_error),
      .sa_esp_key_error       (sa_esp_key_error),
      .esp_sa_unpin_valid     (esp_sa_unpin_valid),
      .esp_sa_unpin_entry     (esp_sa_unpin_entry),
      .host_sa_table_base     (host_sa_table_base),
      .host_sa_key_load       (host_sa_key_load),
      .host_sa_zeroize        (host_sa_zeroize),
      .sa_host_key_loaded     (sa_host_key_loaded),
      .sa_host_zeroize_busy   (sa_host_zeroize_busy),
      .device_key             (device_key),
      .device_key_valid       (device_key_valid),
      .sa_dma_rd_cmd_valid    (rd_cmd_valid[STREAM_SA]),
      .dma_sa_rd_cmd_ready    (rd_cmd_ready[STREAM_SA]),
      .sa_dma_rd_cmd          (rd_cmd[STREAM_SA]),
      .dma_sa_rd_data_valid   (rd_data_valid[STREAM_SA]),
      .sa_dma_rd_data_ready   (rd_data_ready[STREAM_SA]),
      .dma_sa_rd_data         (rd_data[STREAM_SA]),
      .sa_dma_wr_cmd_valid    (wr_cmd_valid[STREAM_SA]),
      .dma_sa_wr_cmd_ready    (wr_cmd_ready[STREAM_SA]),
      .sa_dma_wr_cmd          (wr_cmd[STREAM_SA]),
      .sa_dma_wr_data_valid   (wr_data_valid[STREAM_SA]),
      .dma_sa_wr_data_ready   (wr_data_ready[STREAM_SA]),
      .sa_dma_wr_data         (wr_data[STREAM_SA]),
      .dma_sa_wr_resp_valid   (wr_resp_valid[STREAM_SA]),
      .sa_dma_wr_resp_ready   (wr_resp_ready[STREAM_SA]),
      .dma_sa_wr_resp         (wr_resp[STREAM_SA]),
      .sa_dma_mark_cmd_valid  (wr_cmd_valid[STREAM_MARK]),
      .dma_sa_mark_cmd_ready  (wr_cmd_ready[STREAM_MARK]),
      .sa_dma_mark_cmd        (wr_cmd[STREAM_MARK]),
      .sa_dma_mark_data_valid (wr_data_valid[STREAM_MARK]),
      .dma_sa_mark_data_ready (wr_data_ready[STREAM_MARK]),
      .sa_dma_mark_data       (wr_data[STREAM_MARK]),
      .dma_sa_mark_resp_valid (wr_resp_valid[STREAM_MARK]),
      .sa_dma_mark_resp_ready (wr_resp_ready[STREAM_MARK]),
      .dma_sa_mark_resp       (wr_resp[STREAM_MARK]),
      .sa_host_err_valid      (unit_host_err_valid[ERR_SRC_SA]),
      .sa_host_err            (unit_host_err[ERR_SRC_SA]),
      .sa_esp_state_error     (sa_esp_state_error),
      .sa_err_scrub_ready     (sa_err_scrub_ready),
      .err_sa_scrub_valid     (err_sa_scrub_valid),
      .err_sa_scrub_addr      (err_sa_scrub_addr),
      .sa_err_scrub_result_valid(sa_err_scrub_result_valid),
      .sa_err_scrub_result    (sa_err_scrub_result),
      .sa_err_victim_result_valid(sa_err_victim_result_valid),
      .sa_err_victim_result   (sa_err_victim_result),
      .err_sa_inject_valid    (err_sa_inject_valid),
      .err_sa_inject_memory   (err_sa_inject_memory),
      .err_sa_inject          (err_sa_inject),
      .sa_err_inject_applied  (sa_err_inject_applied),
      .pka_sa_unwrap_req_valid(pka_sa_unwrap_req_valid),
      .sa_pka_unwrap_req_ready(sa_pka_unwrap_req_ready),
      .pka_sa_unwrap_req      (pka_sa_unwrap_req),
      .sa_pka_unwrap_rsp_valid(sa_pka_unwrap_rsp_valid),
      .pka_sa_unwrap_rsp_ready(pka_sa_unwrap_rsp_ready),
      .sa_pka_unwrap_rsp      (sa_pka_unwrap_rsp),
      .sa_hash_open_valid     (sa_hash_open_valid),
      .hash_sa_open_ready     (hash_sa_open_ready),
      .hash_sa_open_context   (hash_sa_open_context),
      .sa_hash_open_alg       (sa_hash_open_alg),
      .sa_hash_chunk_valid    (sa_hash_chunk_valid),
      .hash_sa_chunk_ready    (hash_sa_chunk_ready),
      .sa_hash_chunk          (sa_hash_chunk),
      .hash_sa_result_valid   (hash_sa_result_valid),
      .sa_hash_result_ready   (sa_hash_result_ready),
      .hash_sa_result         (hash_sa_result)
  );

  // Hash cluster
  arr_hash hash (
      .clk                  (clk),
      .rst_n                (core_rst_n),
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

  // ESP engine
  arr_esp #(
      .CHACHA_EN(CHACHA_EN)
  ) esp (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .sched_esp_job_valid   (sched_esp_job_valid),
      .sched_esp_job_id      (sched_esp_job_id),
      .sched_esp_job         (sched_esp_job),
      .sa_esp_hit_valid      (sa_esp_hit_valid),
      .esp_sa_hit_ready      (esp_sa_hit_ready),
      .sa_esp_hit            (sa_esp_hit),
      .esp_sa_state_rd_valid (esp_sa_state_rd_valid),
      .esp_sa_state_rd_entry (esp_sa_state_rd_entry),
      .sa_esp_state_rd_valid (sa_esp_state_rd_valid),
      .sa_esp_params         (sa_esp_params),
      .sa_esp_state          (sa_esp_state),
      .sa_esp_state_error    (sa_esp_state_error),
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
      .sa_esp_key_error      (sa_esp_key_error),
      .esp_sa_unpin_valid    (esp_sa_unpin_valid),
      .esp_sa_unpin_entry    (esp_sa_unpin_entry),
      .esp_lane_valid        (esp_lane_valid),
      .lane_esp_ready        (lane_esp_ready),
      .esp_lane_block        (esp_lane_block),
      .lane_esp_valid        (lane_esp_valid),
      .esp_lane_ready        (esp_lane_ready),
      .lane_esp_block        (lane_esp_block),
      .esp_lane_hmac_valid   (esp_lane_hmac_valid),
      .esp_lane_hmac_block   (esp_lane_hmac_block),
      .lane_esp_hmac_valid   (lane_esp_hmac_valid),
      .lane_esp_hmac_block   (lane_esp_hmac_block),
      .esp_chacha_valid      (esp_chacha_valid),
      .chacha_esp_ready      (chacha_esp_ready),
      .esp_chacha_block      (esp_chacha_block),
      .chacha_esp_valid      (chacha_esp_valid),
      .esp_chacha_ready      (esp_chacha_ready),
      .chacha_esp_block      (chacha_esp_block),
      .esp_dma_hdr_cmd_valid (rd_cmd_valid[STREAM_HDR]),
      .dma_esp_hdr_cmd_ready (rd_cmd_ready[STREAM_HDR]),
      .esp_dma_hdr_cmd       (rd_cmd[STREAM_HDR]),
      .dma_esp_hdr_data_valid(rd_data_valid[STREAM_HDR]),
      .esp_dma_hdr_data_ready(rd_data_ready[STREAM_HDR]),
      .dma_esp_hdr_data      (rd_data[STREAM_HDR]),
      .esp_dma_rd_cmd_valid  ({rd_cmd_valid[STREAM_LANE3], rd_cmd_valid[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_rd_cmd_ready  ({rd_cmd_ready[STREAM_LANE3], rd_cmd_ready[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_rd_cmd        ({rd_cmd[STREAM_LANE3], rd_cmd[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_rd_data_valid ({rd_data_valid[STREAM_LANE3], rd_data_valid[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_rd_data_ready ({rd_data_ready[STREAM_LANE3], rd_data_ready[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_rd_data       ({rd_data[STREAM_LANE3], rd_data[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_wr_cmd_valid  ({wr_cmd_valid[STREAM_LANE3], wr_cmd_valid[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_wr_cmd_ready  ({wr_cmd_ready[STREAM_LANE3], wr_cmd_ready[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_wr_cmd        ({wr_cmd[STREAM_LANE3], wr_cmd[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_wr_data_valid ({wr_data_valid[STREAM_LANE3], wr_data_valid[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_wr_data_ready ({wr_data_ready[STREAM_LANE3], wr_data_ready[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_wr_data       ({wr_data[STREAM_LANE3], wr_data[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_wr_resp_valid ({wr_resp_valid[STREAM_LANE3], wr_resp_valid[STREAM_LANE2:STREAM_LANE0]}),
      .esp_dma_wr_resp_ready ({wr_resp_ready[STREAM_LANE3], wr_resp_ready[STREAM_LANE2:STREAM_LANE0]}),
      .dma_esp_wr_resp       ({wr_resp[STREAM_LANE3], wr_resp[STREAM_LANE2:STREAM_LANE0]}),
      .esp_sched_done_valid  (engine_sched_done_valid[DONE_SRC_ESP]),
      .sched_esp_done_ready  (sched_engine_done_ready[DONE_SRC_ESP]),
      .esp_sched_done        (engine_sched_done[DONE_SRC_ESP]),
      .esp_host_sa_irq_valid (esp_host_sa_irq_valid),
      .host_esp_sa_irq_ready (host_esp_sa_irq_ready),
      .esp_host_sa_irq_sa    (esp_host_sa_irq_sa),
      .esp_host_err_valid    (unit_host_err_valid[ERR_SRC_ESP]),
      .esp_host_err          (unit_host_err[ERR_SRC_ESP]),
      .esp_sa_auth_rd_valid  (esp_sa_auth_rd_valid),
      .esp_sa_auth_rd_entry  (esp_sa_auth_rd_entry),
      .sa_esp_auth_valid     (sa_esp_auth_valid),
      .sa_esp_auth           (sa_esp_auth),
      .sa_esp_auth_error     (sa_esp_auth_error),
      .esp_hash_open_valid   (esp_hash_open_valid),
      .hash_esp_open_ready   (hash_esp_open_ready),
      .hash_esp_open_context (hash_esp_open_context),
      .esp_hash_open         (esp_hash_open),
      .lane_hash_chunk_valid (lane_hash_chunk_valid),
      .hash_lane_chunk_ready (hash_lane_chunk_ready),
      .lane_hash_chunk       (lane_hash_chunk),
      .hash_lane_room        (hash_lane_room),
      .hash_esp_result_valid (hash_esp_result_valid),
      .esp_hash_result_ready (esp_hash_result_ready),
      .hash_esp_result       (hash_esp_result),
      .drbg_esp_rand_valid   (rand_consumer_valid[RAND_CBC_IV]),
      .esp_drbg_rand_ready   (rand_consumer_ready[RAND_CBC_IV]),
      .drbg_esp_rand_word    (rand_consumer_word[RAND_CBC_IV])
  );

  // AES lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    arr_aes_lane aes_lane (
        .clk                      (clk),
        .rst_n                    (core_rst_n),
        .esp_lane_valid           (esp_lane_valid[lane]),
        .lane_esp_ready           (lane_esp_ready[lane]),
        .esp_lane_block           (esp_lane_block[lane]),
        .lane_esp_valid           (lane_esp_valid[lane]),
        .esp_lane_ready           (esp_lane_ready[lane]),
        .lane_esp_block           (lane_esp_block[lane]),
        .esp_lane_hmac_valid      (esp_lane_hmac_valid[lane]),
        .esp_lane_hmac_block      (esp_lane_hmac_block),
        .lane_esp_hmac_valid      (lane_esp_hmac_valid[lane]),
        .lane_esp_hmac_block      (lane_esp_hmac_block[lane])
    );
  end

  // ChaCha20-Poly1305 lane
  if (CHACHA_EN) begin : gen_chacha
    arr_chacha_lane chacha_lane (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .esp_lane_valid(esp_chacha_valid),
        .lane_esp_ready(chacha_esp_ready),
        .esp_lane_block(esp_chacha_block),
        .lane_esp_valid(chacha_esp_valid),
        .esp_lane_ready(esp_chacha_ready),
        .lane_esp_block(chacha_esp_block)
    );
  end else begin : gen_no_chacha
    // The ESP engine keeps the lane's inputs idle in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_chacha_inputs;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_chacha_inputs = esp_chacha_valid ^ esp_chacha_ready ^ (^esp_chacha_block);
    assign chacha_esp_ready = 1'b0;
    assign chacha_esp_valid = 1'b0;
    assign chacha_esp_block = '0;
  end

  // DRBG
  logic drbg_entropy_ready;

  arr_drbg drbg (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .entropy_valid            (entropy_valid),
      .entropy_ready            (drbg_entropy_ready),
      .entropy_data             (entropy_data),
      .host_drbg_cmd_valid      (host_drbg_cmd_valid),
      .host_drbg_cmd            (host_drbg_cmd),
      .host_drbg_extra_valid    (host_drbg_extra_valid),
      .host_drbg_extra          (host_drbg_extra),
      .host_drbg_rct_cutoff     (host_drbg_rct_cutoff),
      .host_drbg_apt_cutoff     (host_drbg_apt_cutoff),
      .host_drbg_reseed_interval(host_drbg_reseed_interval),
      .host_drbg_zeroize        (host_sa_zeroize),
      .drbg_host_instantiated   (drbg_host_instantiated),
      .drbg_host_health_failed  (drbg_host_health_failed),
      .drbg_host_busy           (drbg_host_busy),
      .sched_drbg_job_valid     (sched_drbg_job_valid),
      .drbg_sched_job_ready     (drbg_sched_job_ready),
      .sched_drbg_job           (sched_drbg_job),
      .drbg_sched_done_valid    (engine_sched_done_valid[DONE_SRC_DRBG]),
      .sched_drbg_done_ready    (sched_engine_done_ready[DONE_SRC_DRBG]),
      .drbg_sched_done          (engine_sched_done[DONE_SRC_DRBG]),
      .drbg_dma_wr_cmd_valid    (wr_cmd_valid[STREAM_DRBG]),
      .dma_drbg_wr_cmd_ready    (wr_cmd_ready[STREAM_DRBG]),
      .drbg_dma_wr_cmd          (wr_cmd[STREAM_DRBG]),
      .drbg_dma_wr_data_valid   (wr_data_valid[STREAM_DRBG]),
      .dma_drbg_wr_data_ready   (wr_data_ready[STREAM_DRBG]),
      .drbg_dma_wr_data         (wr_data[STREAM_DRBG]),
      .dma_drbg_wr_resp_valid   (wr_resp_valid[STREAM_DRBG]),
      .drbg_dma_wr_resp_ready   (wr_resp_ready[STREAM_DRBG]),
      .dma_drbg_wr_resp         (wr_resp[STREAM_DRBG]),
      .drbg_rand_valid          (drbg_rand_valid),
      .rand_drbg_ready          (rand_drbg_ready),
      .drbg_rand_word           (drbg_rand_word),
      .drbg_host_err_valid      (unit_host_err_valid[ERR_SRC_DRBG]),
      .drbg_host_err            (unit_host_err[ERR_SRC_DRBG])
  );

  // Gate ready with the DRBG's reset here and not in the unit, because a reset reaching a
  // unit's output is a port-to-port path. A model from random state can start with the
  // synchronizer low, and the DRBG's flops then clear only at the first clock edge.
  assign entropy_ready = drbg_entropy_ready && core_rst_n;

  // Random words, one buffer per consumer
  arr_drbg_rand_arb #(
      .NUM_CONSUMERS(NUM_RAND_CONSUMERS)
  ) rand_arb (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .drbg_usable    (drbg_host_instantiated && !drbg_host_health_failed),
      .drbg_rand_valid(drbg_rand_valid),
      .rand_drbg_ready(rand_drbg_ready),
      .drbg_rand_word (drbg_rand_word),
      .rand_valid     (rand_consumer_valid),
      .rand_ready     (rand_consumer_ready),
      .rand_word      (rand_consumer_word)
  );


  // PKA
  if (PKA_EN) begin : gen_pka
    arr_pka_pkg::unwrap_req_t unwrap_req;
    arr_pka_pkg::unwrap_rsp_t unwrap_rsp;
    dma_cmd_t pka_rd_cmd;
    dma_cmd_t pka_wr_cmd;

    arr_pka pka (
        .clk                      (clk),
        .rst_n                    (core_rst_n),
        .sched_pka_job_valid      (sched_pka_job_valid),
        .pka_sched_job_ready      (pka_sched_job_ready),
        .sched_pka_job            (sched_pka_job),
        .pka_sched_done_valid     (engine_sched_done_valid[DONE_SRC_PKA]),
        .sched_pka_done_ready     (sched_engine_done_ready[DONE_SRC_PKA]),
        .pka_sched_done           (engine_sched_done[DONE_SRC_PKA]),
        .pka_dma_rd_cmd_valid     (rd_cmd_valid[STREAM_PKA]),
        .dma_pka_rd_cmd_ready     (rd_cmd_ready[STREAM_PKA]),
        .pka_dma_rd_cmd           (pka_rd_cmd),
        .dma_pka_rd_data_valid    (rd_data_valid[STREAM_PKA]),
        .pka_dma_rd_data_ready    (rd_data_ready[STREAM_PKA]),
        .dma_pka_rd_data          (rd_data[STREAM_PKA]),
        .pka_dma_wr_cmd_valid     (wr_cmd_valid[STREAM_PKA]),
        .dma_pka_wr_cmd_ready     (wr_cmd_ready[STREAM_PKA]),
        .pka_dma_wr_cmd           (pka_wr_cmd),
        .pka_dma_wr_data_valid    (wr_data_valid[STREAM_PKA]),
        .dma_pka_wr_data_ready    (wr_data_ready[STREAM_PKA]),
        .pka_dma_wr_data          (wr_data[STREAM_PKA]),
        .dma_pka_wr_resp_valid    (wr_resp_valid[STREAM_PKA]),
        .pka_dma_wr_resp_ready    (wr_resp_ready[STREAM_PKA]),
        .dma_pka_wr_resp          (wr_resp[STREAM_PKA]),
        .drbg_pka_rand_valid      (rand_consumer_valid[RAND_PKA]),
        .drbg_pka_rand            (rand_consumer_word[RAND_PKA]),
        .pka_drbg_rand_ready      (rand_consumer_ready[RAND_PKA]),
        .pka_keys_unwrap_req_valid(pka_sa_unwrap_req_valid),
        .keys_pka_unwrap_req_ready(sa_pka_unwrap_req_ready),
        .pka_keys_unwrap_req      (unwrap_req),
        .keys_pka_unwrap_rsp_valid(sa_pka_unwrap_rsp_valid),
        .pka_keys_unwrap_rsp_ready(pka_sa_unwrap_rsp_ready),
        .keys_pka_unwrap_rsp      (unwrap_rsp)
    );

    assign rd_cmd[STREAM_PKA] = pka_rd_cmd;
    assign wr_cmd[STREAM_PKA] = pka_wr_cmd;

    assign pka_sa_unwrap_req.data = unwrap_req.data;
    assign pka_sa_unwrap_req.last = unwrap_req.last;
    assign unwrap_rsp.data = sa_pka_unwrap_rsp.data;
    assign unwrap_rsp.last = sa_pka_unwrap_rsp.last;
    assign unwrap_rsp.fail = sa_pka_unwrap_rsp.fail;
  end else begin : gen_no_pka
    assign pka_sched_job_ready = 1'b0;
    assign engine_sched_done_valid[DONE_SRC_PKA] = 1'b0;
    assign engine_sched_done[DONE_SRC_PKA] = '0;
    assign rand_consumer_ready[RAND_PKA] = 1'b0;
    assign pka_sa_unwrap_req_valid = 1'b0;
    assign pka_sa_unwrap_req = '0;
    assign pka_sa_unwrap_rsp_ready = 1'b0;
    assign rd_cmd_valid[STREAM_PKA] = 1'b0;
    assign rd_cmd[STREAM_PKA] = '0;
    assign rd_data_ready[STREAM_PKA] = 1'b1;
    assign wr_cmd_valid[STREAM_PKA] = 1'b0;
    assign wr_cmd[STREAM_PKA] = '0;
    assign wr_data_valid[STREAM_PKA] = 1'b0;
    assign wr_data[STREAM_PKA] = '0;
    assign wr_resp_ready[STREAM_PKA] = 1'b1;
  end

  // Unused directions of one-way streams
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_idle_stream
    if (stream == STREAM_CQ || stream == STREAM_MSG || stream == STREAM_DRBG ||
        stream == STREAM_MARK) begin : gen_write_only
      assign rd_cmd_valid[stream]  = 1'b0;
      assign rd_cmd[stream]        = '0;
      assign rd_data_ready[stream] = 1'b1;
    end
    if (stream == STREAM_DESC || stream == STREAM_HDR) begin : gen_read_only
      assign wr_cmd_valid[stream]  = 1'b0;
      assign wr_cmd[stream]        = '0;
      assign wr_data_valid[stream] = 1'b0;
      assign wr_data[stream]       = '0;
      assign wr_resp_ready[stream] = 1'b1;
    end
  end

  // DMA
  arr_dma dma (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .core_rst_n           (core_rst_n),
      .host_core_reset      (host_core_reset),
      .rd_cmd_valid         (rd_cmd_valid),
      .rd_cmd_ready         (rd_cmd_ready),
      .rd_cmd               (rd_cmd),
      .rd_data_valid        (rd_data_valid),
      .rd_data_ready        (rd_data_ready),
      .rd_data              (rd_data),
      .wr_cmd_valid         (wr_cmd_valid),
      .wr_cmd_ready         (wr_cmd_ready),
      .wr_cmd               (wr_cmd),
      .wr_data_valid        (wr_data_valid),
      .wr_data_ready        (wr_data_ready),
      .wr_data              (wr_data),
      .wr_resp_valid        (wr_resp_valid),
      .wr_resp_ready        (wr_resp_ready),
      .wr_resp              (wr_resp),
      .m_aw_valid           (dma_aw_valid),
      .m_aw_ready           (dma_aw_ready),
      .m_aw                 (dma_aw),
      .m_w_valid            (dma_w_valid),
      .m_w_ready            (dma_w_ready),
      .m_w                  (dma_w),
      .m_b_valid            (dma_b_valid),
      .m_b_ready            (dma_b_ready),
      .m_b                  (dma_b),
      .m_ar_valid           (dma_ar_valid),
      .m_ar_ready           (dma_ar_ready),
      .m_ar                 (dma_ar),
      .m_r_valid            (dma_r_valid),
      .m_r_ready            (dma_r_ready),
      .m_r                  (dma_r),
      .err_dma_wdog_tick    (err_dma_wdog_tick),
      .err_dma_wdog_limit   (err_dma_wdog_limit),
      .dma_err_timeout_valid(dma_err_timeout_valid),
      .dma_err_timeout_job  (dma_err_timeout_job),
      .dma_host_idle        (dma_host_idle),
      .dma_host_err_valid   (unit_host_err_valid[ERR_SRC_DMA]),
      .dma_host_err         (unit_host_err[ERR_SRC_DMA])
  );

  // Memory port slices
  axi_ax_t port_aw;
  axi_w_t port_w;
  axi_b_t port_b;
  axi_ax_t port_ar;
  axi_r_t port_r;

  arr_reg_slice #(
      .T(axi_ax_t)
  ) aw_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (dma_aw_valid),
      .in_ready (dma_aw_ready),
      .in_data  (dma_aw),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (port_aw)
  );

  arr_reg_slice #(
      .T(axi_w_t)
  ) w_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (dma_w_valid),
      .in_ready (dma_w_ready),
      .in_data  (dma_w),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (port_w)
  );

  arr_reg_slice #(
      .T(axi_b_t)
  ) b_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  (port_b),
      .out_valid(dma_b_valid),
      .out_ready(dma_b_ready),
      .out_data (dma_b)
  );

  arr_reg_slice #(
      .T(axi_ax_t)
  ) ar_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (dma_ar_valid),
      .in_ready (dma_ar_ready),
      .in_data  (dma_ar),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (port_ar)
  );

  arr_reg_slice #(
      .T(axi_r_t)
  ) r_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (port_r),
      .out_valid(dma_r_valid),
      .out_ready(dma_r_ready),
      .out_data (dma_r)
  );

  assign m_axi_awid = port_aw.id;
  assign m_axi_awaddr = port_aw.addr;
  assign m_axi_awlen = port_aw.len;
  assign m_axi_awsize = port_aw.size;
  assign m_axi_awburst = port_aw.burst;
  assign m_axi_awcache = port_aw.cache;
  assign m_axi_awprot = port_aw.prot;
  assign m_axi_wdata = port_w.data;
  assign m_axi_wstrb = port_w.strb;
  assign m_axi_wlast = port_w.last;
  assign port_b.id = m_axi_bid;
  assign port_b.resp = m_axi_bresp;
  assign m_axi_arid = port_ar.id;
  assign m_axi_araddr = port_ar.addr;
  assign m_axi_arlen = port_ar.len;
  assign m_axi_arsize = port_ar.size;
  assign m_axi_arburst = port_ar.burst;
  assign m_axi_arcache = port_ar.cache;
  assign m_axi_arprot = port_ar.prot;
  assign port_r.id = m_axi_rid;
  assign port_r.data = m_axi_rdata;
  assign port_r.resp = m_axi_rresp;
  assign port_r.last = m_axi_rlast;

endmodule
