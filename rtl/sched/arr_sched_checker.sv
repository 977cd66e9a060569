// Port shapes and slot ownership of the scheduler
module arr_sched_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256,
    parameter int unsigned COUNT_W   = 9,
    parameter bit          PKA_EN    = 1'b1
) (
    // A reduced build uses only the low bits of slot and ring numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   clk,
    input logic                   rst_n,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic     [ RING_W-1:0] desc_ring,
    input logic                   free_init_done,
    input logic     [COUNT_W-1:0] free_count,
    input logic                   free_head_valid,
    input logic                   sa_req_valid,
    input sa_req_t                sa_req,
    input logic                   esp_job_valid,
    input logic     [  JOB_W-1:0] esp_job_id,
    input logic                   cmd_valid,
    input dma_cmd_t               cmd,
    input logic                   retire_valid,
    input logic     [        2:0] retire_count,
    input logic                   alloc_valid,
    input logic     [  JOB_W-1:0] alloc_job,
    input logic     [        1:0] alloc_route,
    input logic                   done_valid,
    input logic     [  JOB_W-1:0] done_job,
    input logic                   free_valid,
    input logic     [  JOB_W-1:0] free_job,
    input logic                   timeout_valid,
    input logic     [  JOB_W-1:0] timeout_job,
    input logic                   timeout_abandoned,
    input logic     [COUNT_W-1:0] lookup_count,
    input logic     [COUNT_W-1:0] immediate_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  logic [NUM_JOBS-1:0] slot_live;
  logic [NUM_JOBS-1:0] slot_done;

  // Shadow slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live <= '0;
      slot_done <= '0;
    end else begin
      if (alloc_valid) begin
        slot_live[alloc_job[JOB_INDEX_W-1:0]] <= 1'b1;
      end
      if (done_valid) begin
        slot_done[done_job[JOB_INDEX_W-1:0]] <= 1'b1;
      end
      if (free_valid) begin
        slot_live[free_job[JOB_INDEX_W-1:0]] <= 1'b0;
        slot_done[free_job[JOB_INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Host side
  assert_desc_ring_range :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> 32'(desc_ring) < NUM_RINGS);

  assert_host_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && free_init_done |-> free_count != '0);

  assert_accept_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |-> free_head_valid);

  assert_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |=> !desc_ready);

  assert_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_count != '0 && retire_count <= 3'd4);

  // A build without the PKA has no PKA queue, so decode must never pick that class
  assert_alloc_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !PKA_EN |-> alloc_route != arr_sched_pkg::ROUTE_PKA);

  // Slot ownership
  assert_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !slot_live[alloc_job[JOB_INDEX_W-1:0]] && 32'(alloc_job) < NUM_JOBS);

  assert_done_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> slot_live[done_job[JOB_INDEX_W-1:0]] && 32'(done_job) < NUM_JOBS);

  assert_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !slot_done[done_job[JOB_INDEX_W-1:0]]);

  assert_free_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> slot_live[free_job[JOB_INDEX_W-1:0]] && slot_done[free_job[JOB_INDEX_W-1:0]]);

  // The DMA watchdog marks a job before the engine can store its result, unless the
  // engine watchdog has already completed it
  assert_timeout_before_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_valid |-> slot_live[timeout_job[JOB_INDEX_W-1:0]] &&
      (timeout_abandoned || !slot_done[timeout_job[JOB_INDEX_W-1:0]]) &&
      !(done_valid && done_job == timeout_job));

  assert_esp_job_live :
  assert property (@(posedge clk) disable iff (!rst_n) esp_job_valid |-> slot_live[esp_job_id[JOB_INDEX_W-1:0]]);

  assert_lookup_live :
  assert property (@(posedge clk) disable iff (!rst_n) sa_req_valid |-> slot_live[sa_req.job[JOB_INDEX_W-1:0]]);

  // Class queues hold every slot at most
  assert_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lookup_count) + 32'(immediate_count) <= NUM_JOBS);

  assert_cmd_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.length inside {LEN_W'(16), LEN_W'(32), LEN_W'(48), LEN_W'(64)});

endmodule

bind arr_sched arr_sched_checker #(
    .NUM_RINGS(NUM_RINGS),
    .NUM_JOBS (NUM_JOBS),
    .COUNT_W  ($clog2(NUM_JOBS + 1)),
    .PKA_EN   (PKA_EN)
) checker_inst (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_valid       (host_sched_desc_valid),
    .desc_ready       (sched_host_desc_ready),
    .desc_ring        (host_sched_desc.ring),
    .free_init_done   (free_init_done),
    .free_count       (free_count),
    .free_head_valid  (free_head_valid),
    .sa_req_valid     (sched_sa_req_valid),
    .sa_req           (sched_sa_req),
    .esp_job_valid    (sched_esp_job_valid),
    .esp_job_id       (sched_esp_job_id),
    .cmd_valid        (sched_dma_wr_cmd_valid),
    .cmd              (sched_dma_wr_cmd),
    .retire_valid     (sched_host_retire_valid),
    .retire_count     (sched_host_retire.count),
    .alloc_valid      (alloc_valid),
    .alloc_job        (alloc.job),
    .alloc_route      (alloc.route),
    .done_valid       (done_keep_d1),
    .done_job         (done_job_d1),
    .free_valid       (free_valid),
    .free_job         (free_job),
    .timeout_valid    (err_sched_timeout_valid),
    .timeout_job      (err_sched_timeout_job),
    .timeout_abandoned(dma_timeout_abandoned),
    .lookup_count     (lookup_count),
    .immediate_count  (immediate_count)
);

bind arr_sched arr_handshake_checker #(
    .WIDTH($bits(sa_req_t))
) sa_req_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sched_sa_req_valid),
    .ready  (sa_sched_req_ready),
    .payload(sched_sa_req)
);

bind arr_sched arr_handshake_checker #(
    .WIDTH($bits(dma_cmd_t))
) dma_cmd_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sched_dma_wr_cmd_valid),
    .ready  (dma_sched_wr_cmd_ready),
    .payload(sched_dma_wr_cmd)
);

bind arr_sched arr_handshake_checker #(
    .WIDTH($bits(dma_wr_beat_t))
) dma_data_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sched_dma_wr_data_valid),
    .ready  (dma_sched_wr_data_ready),
    .payload(sched_dma_wr_data)
);
