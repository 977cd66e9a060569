// Credit rules of the weighted arbiter
module arr_wrr_arb_checker #(
    parameter int unsigned WEIGHT_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                grant_held,
    input logic [WEIGHT_W-1:0] grant_held_credit,
    input logic                advance,
    input logic [WEIGHT_W-1:0] advance_credit,
    input logic [WEIGHT_W-1:0] advance_count,
    input logic                holder_valid,
    input logic [WEIGHT_W-1:0] holder_credit
);

  assert_held_credit_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) grant_held |-> (grant_held_credit != '0));

  assert_advance_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> (advance_count != '0 && advance_count <= advance_credit));

  assert_holder_credit :
  assert property (@(posedge clk) disable iff (!rst_n) holder_valid |-> (holder_credit != '0));

endmodule

bind arr_wrr_arb arr_wrr_arb_checker #(
    .WEIGHT_W(WEIGHT_W)
) checker_inst (
    .clk              (clk),
    .rst_n            (rst_n),
    .grant_held       (grant_held),
    .grant_held_credit(grant_held_credit),
    .advance          (advance),
    .advance_credit   (advance_credit),
    .advance_count    (advance_count),
    .holder_valid     (holder_valid),
    .holder_credit    (holder_credit)
);

// The grant rules of the plain arbiter hold here too
bind arr_wrr_arb arr_rr_arb_checker #(
    .N(N)
) grant_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .grant  (grant)
);
