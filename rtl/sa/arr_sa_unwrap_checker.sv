// Sequencing of the PKA key unwrap server
module arr_sa_unwrap_checker
  import arr_sa_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_ready,
    input logic        rsp_valid,
    input logic        rsp_ready,
    // The covers look at the last and fail flags only
    /* verilator lint_off UNUSEDSIGNAL */
    input unwrap_out_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        aes_valid,
    input logic        aes_done,
    input logic        waiting,
    input logic        loading,
    input logic        out_push,
    input logic        out_ready
);

  assert_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) aes_done |-> waiting);

  assert_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !aes_valid);

  assert_ready_only_loading :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> loading);

  assert_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  cover_request :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready);
  cover_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready && rsp.last && rsp.fail);
  cover_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready && rsp.last && !rsp.fail);

endmodule

bind arr_sa_unwrap arr_sa_unwrap_checker checker_inst (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp      (rsp),
    .aes_valid(aes_valid),
    .aes_done (aes_done),
    .waiting  (state == STATE_WAIT),
    .loading  (state == STATE_LOAD),
    .out_push (out_push),
    .out_ready(out_ready)
);

bind arr_sa_unwrap arr_handshake_checker #(
    .WIDTH(128)
) aes_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (aes_valid),
    .ready  (aes_ready),
    .payload(aes_block)
);

bind arr_sa_unwrap arr_handshake_checker #(
    .WIDTH($bits(unwrap_out_t))
) response_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (rsp_valid),
    .ready  (rsp_ready),
    .payload(rsp)
);
