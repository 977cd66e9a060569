// PKA port rules: held transfers, one job at a time, clears before a completion
module arr_pka_job_checker
  import arr_pkg::*;
  import arr_pka_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         done_valid,
    input logic         done_ready,
    input job_done_t    done,
    input logic         rd_cmd_valid,
    input logic         rd_cmd_ready,
    input dma_cmd_t     rd_cmd,
    input logic         wr_cmd_valid,
    input logic         wr_cmd_ready,
    input dma_cmd_t     wr_cmd,
    input logic         wr_data_valid,
    input logic         wr_data_ready,
    input dma_wr_beat_t wr_data,
    input logic         unwrap_req_valid,
    input logic         unwrap_req_ready,
    input unwrap_req_t  unwrap_req,
    input logic         start_valid,
    input logic         start_ready,
    input logic         job_ready,
    input logic         clear_valid,
    input logic         clear_back_done,
    input logic         idle
);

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

  assert_unwrap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unwrap_req_valid && !unwrap_req_ready) |=> (unwrap_req_valid && $stable(
      unwrap_req
  )));

  assert_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_valid && !start_ready) |=> start_valid);

  // A job is taken only when the last one has completed
  assert_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> idle);

  // A job that touched the operand memory completes only after the final clear
  assert_cleared_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> clear_back_done);

  assert_no_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !clear_valid);

endmodule

bind arr_pka_job arr_pka_job_checker checker_inst (
    .clk             (clk),
    .rst_n           (rst_n),
    .done_valid      (done_valid),
    .done_ready      (done_ready),
    .done            (done),
    .rd_cmd_valid    (rd_cmd_valid),
    .rd_cmd_ready    (rd_cmd_ready),
    .rd_cmd          (rd_cmd),
    .wr_cmd_valid    (wr_cmd_valid),
    .wr_cmd_ready    (wr_cmd_ready),
    .wr_cmd          (wr_cmd),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (wr_data_ready),
    .wr_data         (wr_data),
    .unwrap_req_valid(unwrap_req_valid),
    .unwrap_req_ready(unwrap_req_ready),
    .unwrap_req      (unwrap_req),
    .start_valid     (start_valid),
    .start_ready     (start_ready),
    .job_ready       (job_ready),
    .clear_valid     (clear_valid),
    .clear_back_done (cleared),
    .idle            (state == STATE_IDLE)
);
