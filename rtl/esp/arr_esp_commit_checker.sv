// Job table bookkeeping of the per-SA commit order
module arr_esp_commit_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_JOBS = NUM_JOBS_MAX,
    localparam int unsigned ID_W = $clog2(NUM_JOBS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_JOBS-1:0] pending,
    input logic [NUM_JOBS-1:0] done,
    input logic [NUM_JOBS-1:0] waiting,
    input logic                link_valid,
    input logic [    ID_W-1:0] link_job,
    input logic                result_valid,
    input logic [    ID_W-1:0] result_job,
    input logic                pick,
    input logic [    ID_W-1:0] pick_job,
    input logic                read_valid,
    input logic                out_in_ready
);

  assert_link_free :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !pending[link_job]);

  // Every linked job gets exactly one result. A pre-reject can arrive in the cycle its link
  // is written, one cycle after dispatch.
  assert_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (pending[result_job] || (link_valid && link_job == result_job)) &&
      !done[result_job]);

  assert_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> pending[pick_job] && done[pick_job] && !waiting[pick_job]);

  assert_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> out_in_ready);

endmodule

bind arr_esp_commit arr_esp_commit_checker #(
    .NUM_JOBS(NUM_JOBS)
) checker_inst (
    .clk         (clk),
    .rst_n       (rst_n),
    .pending     (pending),
    .done        (done),
    .waiting     (waiting),
    .link_valid  (link_valid),
    .link_job    (link_job),
    .result_valid(result_commit_valid),
    .result_job  (result_job),
    .pick        (pick),
    .pick_job    (pick_job),
    .read_valid  (read_valid),
    .out_in_ready(out_in_ready)
);
