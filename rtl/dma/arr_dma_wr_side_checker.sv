// Credit and response bookkeeping of the write side
module arr_dma_wr_side_checker
  import arr_dma_pkg::*;
#(
    parameter int unsigned CAP = 2,
    parameter int unsigned WR_DEPTH = 32,
    parameter int unsigned CAP_W = 2,
    parameter int unsigned WR_COUNT_W = 6,
    parameter int unsigned CREDIT_W = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     CAP_W-1:0] wr_outstanding,
    input logic [WR_COUNT_W-1:0] free,
    input logic [  CREDIT_W-1:0] resp_credit,
    input logic                  resp_push,
    input logic                  resp_push_ready,
    input logic                  b_valid,
    input logic                  aw_valid,
    input logic                  aw_grant
);

  assert_outstanding_cap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= CAP_W'(CAP));

  assert_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> wr_outstanding != '0);

  assert_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free <= WR_COUNT_W'(WR_DEPTH));

  assert_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> resp_push_ready);

  assert_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) aw_grant |-> aw_valid);

  assert_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) resp_credit <= CREDIT_W'(RESP_DEPTH));

endmodule

bind arr_dma_wr_side arr_dma_wr_side_checker #(
    .CAP       (CAP),
    .WR_DEPTH  (WR_DEPTH),
    .CAP_W     (CAP_W),
    .WR_COUNT_W(WR_COUNT_W),
    .CREDIT_W  ($bits(resp_credit))
) wr_side_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_outstanding (wr_outstanding),
    .free           (free),
    .resp_credit    (resp_credit),
    .resp_push      (resp_push),
    .resp_push_ready(resp_push_ready),
    .b_valid        (b_valid),
    .aw_valid       (aw_valid),
    .aw_grant       (aw_grant)
);
