// GHASH tag timing
module arr_aes_ghash_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_hash,
    input logic in_length,
    input logic out_valid
);

  // The lane delays data beats by exactly this latency
  assert_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_hash && in_length |-> ##3 out_valid);

  assert_tag_requested :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid && in_hash && in_length, 3
  ));

  assert_length_hashed :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_length |-> in_hash);

endmodule

bind arr_aes_ghash arr_aes_ghash_checker checker_inst (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_hash  (in_hash),
    .in_length(in_length),
    .out_valid(out_valid)
);
