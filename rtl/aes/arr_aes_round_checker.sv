// Round pipeline timing
module arr_aes_round_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  assert_two_stages :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##2 out_valid);

  assert_no_extra_block :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, 2));

endmodule

bind arr_aes_round arr_aes_round_checker checker_inst (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
