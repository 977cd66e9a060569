// Timeout requests and slot release of the engine watchdog
module arr_sched_wdog_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 256
) (
    input logic                clk,
    input logic                rst_n,
    input logic                timeout_valid,
    input logic [   JOB_W-1:0] timeout_job,
    input logic                done_valid,
    input logic                done_timeout,
    input logic                done_drop,
    input logic                free_valid,
    input logic [   JOB_W-1:0] free_job,
    input logic                late_done,
    input logic                timeout_accept,
    input logic [     JOB_W:0] held_count,
    input logic [NUM_JOBS-1:0] abandoned_q,
    input logic [NUM_JOBS-1:0] held_q
);

  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  assert_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_valid |-> 32'(timeout_job) < NUM_JOBS);

  // A dropped done is either a stale timeout or the late done of an abandoned slot
  assert_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_drop |-> done_valid && (done_timeout != late_done));

  assert_accept_kept :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_accept |-> !done_drop);

  assert_free_not_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> !abandoned_q[free_job[JOB_INDEX_W-1:0]]);

  assert_held_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_count) <= NUM_JOBS);

  assert_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_count) == 32'($countones(
      abandoned_q
  )));

  assert_release_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q[free_job[JOB_INDEX_W-1:0]] && free_valid |-> !abandoned_q[free_job[JOB_INDEX_W-1:0]]);

endmodule

bind arr_sched_wdog arr_sched_wdog_checker #(
    .NUM_JOBS(NUM_JOBS)
) checker_inst (
    .clk           (clk),
    .rst_n         (rst_n),
    .timeout_valid (timeout_valid),
    .timeout_job   (timeout_job),
    .done_valid    (done_valid),
    .done_timeout  (done_timeout),
    .done_drop     (done_drop),
    .free_valid    (free_valid),
    .free_job      (free_job),
    .late_done     (late_done),
    .timeout_accept(timeout_accept),
    .held_count    (held_count),
    .abandoned_q   (abandoned_q),
    .held_q        (held_q)
);

bind arr_sched_wdog arr_handshake_checker #(
    .WIDTH(JOB_W)
) request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (timeout_valid),
    .ready  (timeout_ready),
    .payload(timeout_job)
);
