// Arbiter invariants
module arr_rr_arb_checker #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic [N-1:0] grant
);

  assert_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  assert_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  assert_grant_when_request :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0));

endmodule

bind arr_rr_arb arr_rr_arb_checker #(
    .N(N)
) checker_inst (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .grant  (grant)
);
