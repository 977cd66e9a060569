// Public-key accelerator: the job front end and the arithmetic core
module arr_pka
  import arr_pkg::*;
  import arr_pka_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         sched_pka_job_valid,
    output logic         pka_sched_job_ready,
    input  pka_job_t     sched_pka_job,
    output logic         pka_sched_done_valid,
    input  logic         sched_pka_done_ready,
    output job_done_t    pka_sched_done,
    output logic         pka_dma_rd_cmd_valid,
    input  logic         dma_pka_rd_cmd_ready,
    output dma_cmd_t     pka_dma_rd_cmd,
    input  logic         dma_pka_rd_data_valid,
    output logic         pka_dma_rd_data_ready,
    input  dma_rd_beat_t dma_pka_rd_data,
    output logic         pka_dma_wr_cmd_valid,
    input  logic         dma_pka_wr_cmd_ready,
    output dma_cmd_t     pka_dma_wr_cmd,
    output logic         pka_dma_wr_data_valid,
    input  logic         dma_pka_wr_data_ready,
    output dma_wr_beat_t pka_dma_wr_data,
    input  logic         dma_pka_wr_resp_valid,
    output logic         pka_dma_wr_resp_ready,
    input  dma_wr_resp_t dma_pka_wr_resp,
    input  logic         drbg_pka_rand_valid,
    input  rand_word_t   drbg_pka_rand,
    output logic         pka_drbg_rand_ready,
    output logic         pka_keys_unwrap_req_valid,
    input  logic         keys_pka_unwrap_req_ready,
    output unwrap_req_t  pka_keys_unwrap_req,
    input  logic         keys_pka_unwrap_rsp_valid,
    output logic         pka_keys_unwrap_rsp_ready,
    input  unwrap_rsp_t  keys_pka_unwrap_rsp
);

  logic start_valid;
  logic start_ready;
  seq_start_t start;
  logic core_done_valid;
  halt_status_e core_done_status;
  logic core_done_error;
  mem_read_t host_read;
  logic [WORD_W-1:0] host_read_data;
  mem_write_t host_write;
  mem_write_t host_mirror_write;
  mem_write_t job_mirror_write;
  logic clear_valid;
  logic [BANK_ADDR_W-1:0] clear_offset;
  logic curve_start;
  logic curve_p384;
  logic curve_done;
  logic random_start;
  logic [2:0] random_count;
  logic random_done;
  logic random_fault;
  mem_write_t job_write;
  mem_write_t load_write;

  // Memory writes of the front end and the ECC loads get a register stage, because their
  // valids follow the unwrap and random-word handshakes at the ports in the same cycle. Both
  // are delayed alike, and the front end starts a routine or a clear at least two cycles
  // after its last word. The front end and the ECC loads never write in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write <= '0;
      host_mirror_write <= '0;
    end else begin
      host_write <= load_write.valid ? load_write : job_write;
      host_mirror_write <= job_mirror_write;
    end
  end

  arr_pka_job front_end (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (sched_pka_job_valid),
      .job_ready        (pka_sched_job_ready),
      .job              (sched_pka_job),
      .done_valid       (pka_sched_done_valid),
      .done_ready       (sched_pka_done_ready),
      .done             (pka_sched_done),
      .rd_cmd_valid     (pka_dma_rd_cmd_valid),
      .rd_cmd_ready     (dma_pka_rd_cmd_ready),
      .rd_cmd           (pka_dma_rd_cmd),
      .rd_data_valid    (dma_pka_rd_data_valid),
      .rd_data_ready    (pka_dma_rd_data_ready),
      .rd_data          (dma_pka_rd_data),
      .wr_cmd_valid     (pka_dma_wr_cmd_valid),
      .wr_cmd_ready     (dma_pka_wr_cmd_ready),
      .wr_cmd           (pka_dma_wr_cmd),
      .wr_data_valid    (pka_dma_wr_data_valid),
      .wr_data_ready    (dma_pka_wr_data_ready),
      .wr_data          (pka_dma_wr_data),
      .wr_resp_valid    (dma_pka_wr_resp_valid),
      .wr_resp_ready    (pka_dma_wr_resp_ready),
      .wr_resp          (dma_pka_wr_resp),
      .unwrap_req_valid (pka_keys_unwrap_req_valid),
      .unwrap_req_ready (keys_pka_unwrap_req_ready),
      .unwrap_req       (pka_keys_unwrap_req),
      .unwrap_rsp_valid (keys_pka_unwrap_rsp_valid),
      .unwrap_rsp_ready (pka_keys_unwrap_rsp_ready),
      .unwrap_rsp       (keys_pka_unwrap_rsp),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start            (start),
      .core_done_valid  (core_done_valid),
      .core_done_status (core_done_status),
      .core_done_error  (core_done_error),
      .host_read        (host_read),
      .host_read_data   (host_read_data),
      .host_write       (job_write),
      .host_mirror_write(job_mirror_write),
      .clear_valid      (clear_valid),
      .clear_offset     (clear_offset),
      .curve_start      (curve_start),
      .curve_p384       (curve_p384),
      .curve_done       (curve_done),
      .random_start     (random_start),
      .random_count     (random_count),
      .random_done      (random_done),
      .random_fault     (random_fault)
  );

  arr_pka_ecc_load ecc_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .curve_start (curve_start),
      .curve_p384  (curve_p384),
      .curve_done  (curve_done),
      .random_start(random_start),
      .random_count(random_count),
      .random_done (random_done),
      .random_fault(random_fault),
      .rand_valid  (drbg_pka_rand_valid),
      .rand_ready  (pka_drbg_rand_ready),
      .rand_word   (drbg_pka_rand),
      .slot_shift  (start.slot_shift),
      .mem_write   (load_write)
  );

  arr_pka_core core (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start            (start),
      .done_valid       (core_done_valid),
      .done_status      (core_done_status),
      .done_error       (core_done_error),
      .host_read        (host_read),
      .host_read_data   (host_read_data),
      .host_write       (host_write),
      .host_mirror_write(host_mirror_write),
      .clear_valid      (clear_valid),
      .clear_offset     (clear_offset)
  );

endmodule
