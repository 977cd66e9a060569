// Job scheduler. Each fetched descriptor gets a slot from the free list, is decoded and
// validated, is written into the job table and linked at the tail of its ring, and then
// goes to its class queue: the ordered SA lookup stream, the PKA queue, the DRBG queue,
// or the immediate path for jobs that complete at once. Engine results are stored as they arrive, and the
// reorder and completion writer retire each ring's jobs in fetch order as CQ writes.
module arr_sched
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256,
    parameter bit          PKA_EN    = 1'b1
) (
    input  logic                            clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            host_sched_desc_valid,
    output logic                            sched_host_desc_ready,
    input  fetch_desc_t                     host_sched_desc,
    output logic                            sched_host_retire_valid,
    output retire_t                         sched_host_retire,
    input  logic                            host_sched_ring_clear_valid,
    input  logic         [      RING_W-1:0] host_sched_ring_clear_ring,
    output logic                            sched_sa_req_valid,
    input  logic                            sa_sched_req_ready,
    output sa_req_t                         sched_sa_req,
    output logic                            sched_esp_job_valid,
    output logic         [       JOB_W-1:0] sched_esp_job_id,
    output esp_job_t                        sched_esp_job,
    output logic                            sched_pka_job_valid,
    // A build without the PKA never offers a PKA job
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            pka_sched_job_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output pka_job_t                        sched_pka_job,
    output logic                            sched_drbg_job_valid,
    input  logic                            drbg_sched_job_ready,
    output drbg_job_t                       sched_drbg_job,
    input  logic         [NUM_DONE_SRC-1:0] engine_sched_done_valid,
    output logic         [NUM_DONE_SRC-1:0] sched_engine_done_ready,
    input  job_done_t    [NUM_DONE_SRC-1:0] engine_sched_done,
    output logic                            sched_dma_wr_cmd_valid,
    input  logic                            dma_sched_wr_cmd_ready,
    output dma_cmd_t                        sched_dma_wr_cmd,
    output logic                            sched_dma_wr_data_valid,
    input  logic                            dma_sched_wr_data_ready,
    output dma_wr_beat_t                    sched_dma_wr_data,
    input  logic                            dma_sched_wr_resp_valid,
    output logic                            sched_dma_wr_resp_ready,
    input  dma_wr_resp_t                    dma_sched_wr_resp,
    output logic                            sched_host_err_valid,
    output err_event_t                      sched_host_err,
    output logic                            sched_err_done_valid,
    output status_e                         sched_err_done_status,
    output logic                            sched_err_scrub_ready,
    input  logic                            err_sched_scrub_valid,
    input  logic         [SCRUB_ADDR_W-1:0] err_sched_scrub_addr,
    output logic                            sched_err_scrub_result_valid,
    output scrub_result_t                   sched_err_scrub_result,
    input  logic                            err_sched_inject_info_valid,
    input  logic                            err_sched_inject_result_valid,
    input  logic                            err_sched_inject_link_valid,
    input  ecc_inject_t                     err_sched_inject,
    output logic                            sched_err_inject_applied,
    input  logic                            err_sched_timeout_valid,
    input  logic         [       JOB_W-1:0] err_sched_timeout_job,
    input  logic                            sa_sched_hit_valid,
    input  logic         [       JOB_W-1:0] sa_sched_hit_job,
    input  logic                            err_sched_wdog_tick,
    input  logic         [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] err_sched_wdog_limit,
    output logic                            sched_err_engine_timeout_valid,
    output logic                            sched_err_timeout_report_valid,
    output err_event_t                      sched_err_timeout_report,
    output logic         [         JOB_W:0] sched_err_wdog_held,
    output logic                            sched_err_fault_report_valid,
    output err_event_t                      sched_err_fault_report,
    output logic                            sched_err_halt_valid,
    output logic         [      RING_W-1:0] sched_err_halt_ring,
    output logic                            sched_err_halt_lost_info,
    output logic                            sched_host_slot_valid,
    output logic         [      RING_W-1:0] sched_host_slot_ring,
    output logic                            sched_host_slot_release
);

  localparam int unsigned DONE_IMMEDIATE = NUM_DONE_SRC;
  localparam int unsigned DONE_TIMEOUT = NUM_DONE_SRC + 1;
  localparam int unsigned NUM_DONE_INPUTS = NUM_DONE_SRC + 2;
  localparam int unsigned DONE_INDEX_W = $clog2(NUM_DONE_INPUTS);
  localparam int unsigned FREE_COUNT_W = $clog2(NUM_JOBS + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_JOBS + 1);

  // Descriptor intake
  logic desc_accept;
  logic free_init_done;
  logic free_head_valid;
  logic free_head_valid_next;
  logic [JOB_W-1:0] free_head_job;
  logic [FREE_COUNT_W-1:0] free_count;
  logic free_valid;
  logic [JOB_W-1:0] free_job;

  // Decoded job
  logic alloc_valid;
  // A build without the PKA reads none of the PKA job fields
  /* verilator lint_off UNUSEDSIGNAL */
  decoded_t alloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic alloc_contiguous;

  // Class queues
  logic lookup_push;
  logic lookup_pop_valid;
  logic lookup_pop_ready;
  sa_req_t lookup_pop;
  logic [QUEUE_COUNT_W-1:0] lookup_count;
  logic lookup_slice_ready;
  logic immediate_push;
  immediate_t immediate_in;
  logic immediate_pop_valid;
  logic immediate_pop_ready;
  immediate_t immediate_pop;
  logic [QUEUE_COUNT_W-1:0] immediate_count;
  logic drbg_push;
  logic drbg_pop_valid;
  logic drbg_pop_ready;
  drbg_job_t drbg_pop;
  // Depth is for the checker and debug only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] drbg_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Done inputs
  logic [NUM_DONE_SRC-1:0] done_slice_valid;
  job_done_t [NUM_DONE_SRC-1:0] done_slice;
  logic [NUM_DONE_INPUTS-1:0] done_request;
  logic [NUM_DONE_INPUTS-1:0] done_grant;
  logic [DONE_INDEX_W-1:0] done_grant_index;
  logic done_grant_valid;
  job_done_t [NUM_DONE_INPUTS-1:0] done_inputs;
  logic done_valid_d1;
  logic [JOB_W-1:0] done_job_d1;
  job_result_t done_result_d1;
  logic done_timeout_d1;
  logic done_drop_d1;
  logic done_keep_d1;
  logic [NUM_JOBS-1:0] timed_out;
  job_result_t done_result_stored;

  // Fault-check reports
  logic [DONE_INDEX_W-1:0] done_source_d1;
  logic fault_read;
  logic fault_read_d2;
  logic [JOB_W-1:0] fault_job_d2;
  unit_e fault_unit_d2;
  logic [RING_W-1:0] fault_ring;

  // Engine watchdog
  logic wdog_timeout_valid;
  logic [JOB_W-1:0] wdog_timeout_job;
  logic retire_free_valid;
  logic [JOB_W-1:0] retire_free_job;
  logic [RING_W-1:0] retire_free_ring;
  // Only the checker looks at it
  /* verilator lint_off UNUSEDSIGNAL */
  logic dma_timeout_abandoned;
  /* verilator lint_on UNUSEDSIGNAL */

  // Retirement
  logic batch_valid;
  logic batch_ready;
  batch_t batch;
  logic link_write_valid;
  logic [JOB_W-1:0] link_write_job;
  job_link_t link_write_data;
  logic link_read_valid;
  logic [JOB_W-1:0] link_read_job;
  job_link_t link_read_data;
  logic link_read_error;
  logic table_read_valid;
  logic [JOB_W-1:0] table_read_job;
  job_info_t table_info;
  logic table_info_error;
  job_result_t table_result;
  logic table_result_error;
  logic resume_valid;
  logic [RING_W-1:0] resume_ring;

  // Intake, at most one descriptor every other cycle
  assign desc_accept = host_sched_desc_valid && sched_host_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_host_desc_ready <= 1'b0;
    end else begin
      sched_host_desc_ready <= free_init_done && !desc_accept && free_head_valid_next;
    end
  end

  arr_sched_free_list #(
      .NUM_JOBS(NUM_JOBS)
  ) free_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (free_init_done),
      .alloc          (desc_accept),
      .head_valid     (free_head_valid),
      .head_job       (free_head_job),
      .head_valid_next(free_head_valid_next),
      .free_valid     (free_valid),
      .free_job       (free_job),
      .free_count     (free_count)
  );

  arr_sched_decode #(
      .NUM_RINGS(NUM_RINGS),
      .PKA_EN   (PKA_EN)
  ) decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (desc_accept),
      .in_desc       (host_sched_desc),
      .in_job        (free_head_job),
      .out_valid     (alloc_valid),
      .out_decoded   (alloc),
      .out_contiguous(alloc_contiguous)
  );

  // ESP job parameters, out before the lookup request can leave its queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_esp_job_valid <= 1'b0;
    end else begin
      sched_esp_job_valid <= alloc_valid && (alloc.route == ROUTE_LOOKUP)
          && (alloc.sa_req.op inside {SA_OP_ESP_OUT, SA_OP_ESP_IN});
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      sched_esp_job_id <= alloc.job;
      sched_esp_job <= alloc.esp_job;
    end
  end

  // SA lookup stream in arrival order
  assign lookup_push = alloc_valid && (alloc.route == ROUTE_LOOKUP);

  arr_sched_queue #(
      .T    (sa_req_t),
      .DEPTH(NUM_JOBS)
  ) lookup_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lookup_push),
      .push_data (alloc.sa_req),
      .pop_valid (lookup_pop_valid),
      .pop_ready (lookup_pop_ready),
      .pop_data  (lookup_pop),
      .count     (lookup_count)
  );

  arr_reg_slice #(
      .T(sa_req_t)
  ) lookup_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_pop_valid),
      .in_ready (lookup_slice_ready),
      .in_data  (lookup_pop),
      .out_valid(sched_sa_req_valid),
      .out_ready(sa_sched_req_ready),
      .out_data (sched_sa_req)
  );

  assign lookup_pop_ready = lookup_slice_ready;

  // Jobs that complete at once
  assign immediate_push = alloc_valid && (alloc.route == ROUTE_IMMEDIATE);
  assign immediate_in.job = alloc.job;
  assign immediate_in.status = alloc.status;

  arr_sched_queue #(
      .T    (immediate_t),
      .DEPTH(NUM_JOBS)
  ) immediate_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(immediate_push),
      .push_data (immediate_in),
      .pop_valid (immediate_pop_valid),
      .pop_ready (immediate_pop_ready),
      .pop_data  (immediate_pop),
      .count     (immediate_count)
  );

  // PKA jobs in arrival order, in a queue that holds every slot as the DRBG's does. A build
  // without the PKA never routes a job here.
  if (PKA_EN) begin : g_pka_queue
    logic pka_push;
    logic pka_pop_valid;
    logic pka_pop_ready;
    pka_job_t pka_pop;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [QUEUE_COUNT_W-1:0] pka_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pka_push = alloc_valid && (alloc.route == ROUTE_PKA);

    arr_sched_queue #(
        .T    (pka_job_t),
        .DEPTH(NUM_JOBS)
    ) pka_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pka_push),
        .push_data (alloc.pka_job),
        .pop_valid (pka_pop_valid),
        .pop_ready (pka_pop_ready),
        .pop_data  (pka_pop),
        .count     (pka_count)
    );

    arr_reg_slice #(
        .T(pka_job_t)
    ) pka_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pka_pop_valid),
        .in_ready (pka_pop_ready),
        .in_data  (pka_pop),
        .out_valid(sched_pka_job_valid),
        .out_ready(pka_sched_job_ready),
        .out_data (sched_pka_job)
    );
  end else begin : g_no_pka
    assign sched_pka_job_valid = 1'b0;
    assign sched_pka_job = '0;
  end

  // DRBG jobs in arrival order. The queue holds every slot, so a DRBG that stops taking
  // jobs never backs up into decode or the other classes.
  assign drbg_push = alloc_valid && (alloc.route == ROUTE_DRBG);

  arr_sched_queue #(
      .T    (drbg_job_t),
      .DEPTH(NUM_JOBS)
  ) drbg_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drbg_push),
      .push_data (alloc.drbg_job),
      .pop_valid (drbg_pop_valid),
      .pop_ready (drbg_pop_ready),
      .pop_data  (drbg_pop),
      .count     (drbg_count)
  );

  arr_reg_slice #(
      .T(drbg_job_t)
  ) drbg_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drbg_pop_valid),
      .in_ready (drbg_pop_ready),
      .in_data  (drbg_pop),
      .out_valid(sched_drbg_job_valid),
      .out_ready(drbg_sched_job_ready),
      .out_data (sched_drbg_job)
  );

  // Done inputs, registered per source
  for (genvar source = 0; source < NUM_DONE_SRC; source++) begin : g_done_slice
    arr_reg_slice #(
        .T(job_done_t)
    ) done_slice_inst (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (engine_sched_done_valid[source]),
        .in_ready (sched_engine_done_ready[source]),
        .in_data  (engine_sched_done[source]),
        .out_valid(done_slice_valid[source]),
        .out_ready(done_grant[source]),
        .out_data (done_slice[source])
    );
  end

  always_comb begin
    done_inputs = '0;
    done_inputs[NUM_DONE_SRC-1:0] = done_slice;
    done_inputs[DONE_IMMEDIATE].job = immediate_pop.job;
    done_inputs[DONE_IMMEDIATE].status = immediate_pop.status;
    done_inputs[DONE_TIMEOUT].job = wdog_timeout_job;
    done_inputs[DONE_TIMEOUT].status = ST_TIMEOUT;
  end

  assign done_request = {wdog_timeout_valid, immediate_pop_valid, done_slice_valid};
  assign immediate_pop_ready = done_grant[DONE_IMMEDIATE];

  arr_rr_arb #(
      .N(NUM_DONE_INPUTS)
  ) done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_request),
      .advance    (1'b1),
      .grant      (done_grant),
      .grant_index(done_grant_index),
      .grant_valid(done_grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_d1 <= 1'b0;
      done_timeout_d1 <= 1'b0;
    end else begin
      done_valid_d1 <= done_grant_valid;
      done_timeout_d1 <= done_grant[DONE_TIMEOUT];
    end
  end

  always_ff @(posedge clk) begin
    if (done_grant_valid) begin
      done_source_d1 <= done_grant_index;
      done_job_d1 <= done_inputs[done_grant_index].job;
      done_result_d1.status <= done_inputs[done_grant_index].status;
      done_result_d1.soft_lifetime <= done_inputs[done_grant_index].soft_lifetime;
      done_result_d1.out_len <= done_inputs[done_grant_index].out_len;
      done_result_d1.info <= done_inputs[done_grant_index].info;
    end
  end

  // Timed-out jobs. The DMA marks a job here before it hands the engine the error
  // responses that stand in for the lost ones, so the engine's bus error is stored as
  // timeout instead. Every job passes the result write once, which clears its mark, and
  // a new job in the slot clears it too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (err_sched_timeout_valid && err_sched_timeout_job == JOB_W'(job)) begin
          timed_out[job] <= 1'b1;
        end else if ((done_valid_d1 && done_job_d1 == JOB_W'(job)) ||
                     (alloc_valid && alloc.job == JOB_W'(job))) begin
          timed_out[job] <= 1'b0;
        end
      end
    end
  end

  // Engine watchdog. Its timeouts and the late dones it drops both pass the done stage,
  // so the job table, the reorder and the counts see exactly one result per job.
  arr_sched_wdog #(
      .NUM_JOBS(NUM_JOBS)
  ) watchdog (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tick                 (err_sched_wdog_tick),
      .limit                (err_sched_wdog_limit),
      .alloc_valid          (alloc_valid),
      .alloc_job            (alloc.job),
      .alloc_ring           (alloc.ring),
      .lookup_valid         (sched_sa_req_valid && sa_sched_req_ready),
      .lookup_job           (sched_sa_req.job),
      .hit_valid            (sa_sched_hit_valid),
      .hit_job              (sa_sched_hit_job),
      .pka_valid            (sched_pka_job_valid && pka_sched_job_ready),
      .pka_job              (sched_pka_job.job),
      .drbg_valid           (sched_drbg_job_valid && drbg_sched_job_ready),
      .drbg_job             (sched_drbg_job.job),
      .hash_valid           (1'b0),
      .hash_job             ('0),
      .timeout_valid        (wdog_timeout_valid),
      .timeout_ready        (done_grant[DONE_TIMEOUT]),
      .timeout_job          (wdog_timeout_job),
      .done_valid           (done_valid_d1),
      .done_job             (done_job_d1),
      .done_timeout         (done_timeout_d1),
      .done_drop            (done_drop_d1),
      .retire_free_valid    (retire_free_valid),
      .retire_free_job      (retire_free_job),
      .retire_free_ring     (retire_free_ring),
      .free_valid           (free_valid),
      .free_job             (free_job),
      .slot_valid           (sched_host_slot_valid),
      .slot_ring            (sched_host_slot_ring),
      .slot_release         (sched_host_slot_release),
      .dma_timeout_valid    (err_sched_timeout_valid),
      .dma_timeout_job      (err_sched_timeout_job),
      .engine_timeout_valid (sched_err_engine_timeout_valid),
      .report_valid         (sched_err_timeout_report_valid),
      .report               (sched_err_timeout_report),
      .held_count           (sched_err_wdog_held),
      .dma_timeout_abandoned(dma_timeout_abandoned)
  );

  assign done_keep_d1 = done_valid_d1 && !done_drop_d1;

  always_comb begin
    done_result_stored = done_result_d1;
    if (timed_out[done_job_d1] && done_result_d1.status == ST_BUS_ERROR) begin
      done_result_stored.status = ST_TIMEOUT;
    end
  end

  // Job table
  arr_sched_job_table #(
      .NUM_JOBS(NUM_JOBS)
  ) job_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_job        (alloc.job),
      .alloc_info       (alloc.info),
      .done_valid       (done_keep_d1),
      .done_job         (done_job_d1),
      .done_result      (done_result_stored),
      .read_valid       (table_read_valid),
      .read_job         (table_read_job),
      .read_info        (table_info),
      .read_info_error  (table_info_error),
      .read_result      (table_result),
      .read_result_error(table_result_error),
      .link_write_valid (link_write_valid),
      .link_write_job   (link_write_job),
      .link_write_data  (link_write_data),
      .link_read_valid  (link_read_valid),
      .link_read_job    (link_read_job),
      .link_read_data   (link_read_data),
      .link_read_error  (link_read_error),
      .scrub_ready        (sched_err_scrub_ready),
      .scrub_valid        (err_sched_scrub_valid),
      .scrub_addr         (err_sched_scrub_addr),
      .scrub_result_valid (sched_err_scrub_result_valid),
      .scrub_result       (sched_err_scrub_result),
      .inject_info_valid  (err_sched_inject_info_valid),
      .inject_result_valid(err_sched_inject_result_valid),
      .inject_link_valid  (err_sched_inject_link_valid),
      .inject             (err_sched_inject),
      .inject_applied     (sched_err_inject_applied)
  );

  // Fault-check failures go to the first-error capture with the unit, ring and job. The
  // ring comes from a RAM of its own, so these reads never wait on the watchdog's.
  assign fault_read = done_keep_d1 && done_result_stored.status == ST_FAULT_CHECK;

  arr_ram_1r1w #(
      .WIDTH(RING_W),
      .DEPTH(NUM_JOBS)
  ) fault_ring_ram (
      .clk         (clk),
      .write_enable(alloc_valid),
      .write_addr  (alloc.job[$clog2(NUM_JOBS)-1:0]),
      .write_data  (alloc.ring),
      .read_enable (fault_read),
      .read_addr   (done_job_d1[$clog2(NUM_JOBS)-1:0]),
      .read_data   (fault_ring)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_read_d2 <= 1'b0;
    end else begin
      fault_read_d2 <= fault_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_read) begin
      fault_job_d2 <= done_job_d1;
      unique case (32'(done_source_d1))
        DONE_SRC_SA: fault_unit_d2 <= UNIT_SA;
        DONE_SRC_ESP: fault_unit_d2 <= UNIT_ESP;
        DONE_SRC_PKA: fault_unit_d2 <= UNIT_PKA;
        DONE_SRC_DRBG: fault_unit_d2 <= UNIT_DRBG;
        default: fault_unit_d2 <= UNIT_SCHED;
      endcase
    end
  end

  assign sched_err_fault_report_valid = fault_read_d2;
  assign sched_err_fault_report = '{
          unit: fault_unit_d2,
          code: ST_FAULT_CHECK,
          ring: fault_ring,
          job: fault_job_d2,
          addr: '0
      };

  // Every job passes the result write exactly once, so the error manager counts it here
  assign sched_err_done_valid  = done_keep_d1;
  assign sched_err_done_status = done_result_stored.status;

  // Per-ring order
  arr_sched_reorder #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS)
  ) reorder (
      .clk              (clk),
      .rst_n            (rst_n),
      .append_valid     (alloc_valid),
      .append_ring      (alloc.ring),
      .append_job       (alloc.job),
      .append_contiguous(alloc_contiguous),
      .done_valid       (done_keep_d1),
      .done_job         (done_job_d1),
      .link_write_valid (link_write_valid),
      .link_write_job   (link_write_job),
      .link_write_data  (link_write_data),
      .link_read_valid  (link_read_valid),
      .link_read_job    (link_read_job),
      .link_read_data   (link_read_data),
      .link_read_error  (link_read_error),
      .resume_valid     (resume_valid),
      .resume_ring      (resume_ring),
      .batch_valid      (batch_valid),
      .batch_ready      (batch_ready),
      .batch            (batch)
  );

  arr_sched_cq_writer #(
      .NUM_RINGS(NUM_RINGS)
  ) cq_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .batch_valid       (batch_valid),
      .batch_ready       (batch_ready),
      .batch             (batch),
      .table_read_valid  (table_read_valid),
      .table_read_job    (table_read_job),
      .table_info        (table_info),
      .table_info_error  (table_info_error),
      .table_result      (table_result),
      .table_result_error(table_result_error),
      .ring_clear_valid  (host_sched_ring_clear_valid),
      .ring_clear_ring   (host_sched_ring_clear_ring),
      .wr_cmd_valid      (sched_dma_wr_cmd_valid),
      .wr_cmd_ready      (dma_sched_wr_cmd_ready),
      .wr_cmd            (sched_dma_wr_cmd),
      .wr_data_valid     (sched_dma_wr_data_valid),
      .wr_data_ready     (dma_sched_wr_data_ready),
      .wr_data           (sched_dma_wr_data),
      .wr_resp_valid     (dma_sched_wr_resp_valid),
      .wr_resp_ready     (sched_dma_wr_resp_ready),
      .wr_resp           (dma_sched_wr_resp),
      .retire_valid      (sched_host_retire_valid),
      .retire            (sched_host_retire),
      .free_valid        (retire_free_valid),
      .free_job          (retire_free_job),
      .free_ring         (retire_free_ring),
      .resume_valid      (resume_valid),
      .resume_ring       (resume_ring),
      .halt_valid        (sched_err_halt_valid),
      .halt_ring         (sched_err_halt_ring),
      .halt_lost_info    (sched_err_halt_lost_info),
      .err_valid         (sched_host_err_valid),
      .err               (sched_host_err)
  );

endmodule
