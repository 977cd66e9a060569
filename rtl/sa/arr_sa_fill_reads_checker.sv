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
    input logic            tail_select,
    input logic            tail_request,
    input logic            drop_taken,
    input logic [MISS_W:0] drop,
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
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_cmd_valid && !tail_select) |-> issued < count);

  assert_tail_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_select |-> issued != '0);

  assert_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) drop_taken |-> drop != '0);

  assert_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_request |-> drop == '0);

endmodule

bind arr_sa_fill_reads arr_sa_fill_reads_checker checker_inst (
    .clk         (clk),
    .rst_n       (rst_n),
    .miss_valid  (miss_valid),
    .head_pop    (head_pop),
    .head_offered(head_offered),
    .rd_cmd_valid(rd_cmd_valid),
    .tail_select (tail_select),
    .tail_request(tail_request),
    .drop_taken  (drop_taken),
    .drop        (drop_q),
    .count       (count_q),
    .issued      (issued_q)
);

bind arr_sa_fill_reads arr_handshake_checker #(
    .WIDTH($bits(dma_cmd_t))
) read_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (rd_cmd_valid),
    .ready  (rd_cmd_ready),
    .payload(rd_cmd)
);
