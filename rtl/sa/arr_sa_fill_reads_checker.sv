// Miss queue and read-ahead invariants
module arr_sa_fill_reads_checker
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            miss_valid,
    input logic            head_pop,
    input logic            head_offered,
    input logic            rd_cmd_valid,
    input logic            rd_cmd_ready,
    input logic [MISS_W:0] count,
    input logic [MISS_W:0] issued
);

  assert_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid |-> (count < (MISS_W + 1)'(MISS_ENTRIES) || head_pop));

  assert_issued_queued :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= count);

  assert_pop_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> !head_offered);

  assert_read_queued :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> issued < count);

  assert_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_cmd_valid && !rd_cmd_ready) |=> rd_cmd_valid);

endmodule

bind arr_sa_fill_reads arr_sa_fill_reads_checker checker_inst (
    .clk         (clk),
    .rst_n       (rst_n),
    .miss_valid  (miss_valid),
    .head_pop    (head_pop),
    .head_offered(head_offered),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .count       (count_q),
    .issued      (issued_q)
);
