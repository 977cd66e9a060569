// Write FIFO room and response pairing of the completion writer
module arr_sched_cq_writer_checker
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned INFLIGHT_COUNT_W = 4,
    parameter int unsigned INFLIGHT_DEPTH   = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        write_push,
    input logic                        write_in_ready,
    input logic                        resp_out_valid,
    input logic [           JOB_W-1:0] resp_job,
    input logic [   DMA_CONTEXT_W-1:0] resp_slot,
    input logic                        inflight_out_valid,
    input logic [           JOB_W-1:0] inflight_first_job,
    input logic [INFLIGHT_COUNT_W-1:0] inflight_count,
    input logic                        table_read_valid,
    input logic                        free_valid,
    input logic                        retire_valid
);

  assert_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_in_ready);

  assert_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_out_valid |-> inflight_out_valid);

  assert_resp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_out_valid |-> resp_job == inflight_first_job && resp_slot == '0);

  assert_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_count) <= INFLIGHT_DEPTH);

  assert_retire_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> $past(free_valid));

  cover_reads_during_retire :
  cover property (@(posedge clk) disable iff (!rst_n) table_read_valid && free_valid);

endmodule

bind arr_sched_cq_writer arr_sched_cq_writer_checker #(
    .INFLIGHT_COUNT_W(INFLIGHT_COUNT_W),
    .INFLIGHT_DEPTH  (INFLIGHT_DEPTH)
) checker_inst (
    .clk               (clk),
    .rst_n             (rst_n),
    .write_push        (write_push),
    .write_in_ready    (write_in_ready),
    .resp_out_valid    (resp_out_valid),
    .resp_job          (resp_out.job),
    .resp_slot         (resp_out.slot),
    .inflight_out_valid(inflight_out_valid),
    .inflight_first_job(inflight_head.jobs[0]),
    .inflight_count    (inflight_count),
    .table_read_valid  (table_read_valid),
    .free_valid        (free_valid),
    .retire_valid      (retire_valid)
);
