// Poly1305 sequencing invariants
module arr_chacha_poly_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   block_issue,
    input logic                                   fold_issue,
    input logic                                   power_issue,
    input logic                                   key_take,
    input logic                                   write_lane,
    input logic [arr_chacha_pkg::POLY_LANE_W-1:0] write_index,
    input logic [ arr_chacha_pkg::POLY_LANES-1:0] lane_busy,
    input logic                                   final_valid,
    input logic                                   s_valid
);

  // One operation per multiplier slot
  assert_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {block_issue, fold_issue, power_issue}
  ));

  assert_no_key_with_block :
  assert property (@(posedge clk) disable iff (!rst_n) !(key_take && block_issue));

  // An accumulator is written back only while it has its one operation in flight
  assert_lane_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n) write_lane |-> lane_busy[write_index]);

  assert_s_present :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid |-> s_valid);

endmodule

bind arr_chacha_poly arr_chacha_poly_checker checker_inst (
    .clk        (clk),
    .rst_n      (rst_n),
    .block_issue(block_issue),
    .fold_issue (fold_issue),
    .power_issue(power_issue),
    .key_take   (key_take),
    .write_lane (write_lane),
    .write_index(mul_out_tag.index),
    .lane_busy  (lane_busy),
    .final_valid(final_valid),
    .s_valid    (s_valid)
);
