// Montgomery column rules: result range, one memory write a cycle, pair carries
module arr_pka_mont_column_checker
  import arr_pka_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       top_valid,
    input logic       top_last_row,
    input logic       top_narrow,
    input logic [2:0] top_word,
    input logic       upper_valid,
    input logic       column_result,
    input logic       pair_valid,
    input logic [2:0] middle_carry
);

  // A final result is below 2N < 2^(64 cols), so nothing is left above the last word. In
  // narrow mode N < 2^(64 (cols - 1)) and the top word holds at most the bit of 2N.
  assert_result_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (top_valid && top_last_row) |-> (top_narrow ? top_word <= 3'd1 : top_word == '0));

  // The top stage, the upper word and the column stage never write in the same cycle
  assert_one_result_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {top_valid, upper_valid, column_result}
  ));

  // The carry into a pair's upper column selects one of three sums
  assert_pair_middle_carry :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |-> middle_carry <= 3'd2);

endmodule

bind arr_pka_mont_column arr_pka_mont_column_checker checker_inst (
    .clk          (clk),
    .rst_n        (rst_n),
    .top_valid    (top_valid),
    .top_last_row (top_last_row),
    .top_narrow   (top_narrow),
    .top_word     (top_word),
    .upper_valid  (upper_valid),
    .column_result(column_result),
    .pair_valid   (slot_y.valid && slot_y.pair),
    .middle_carry (middle_carry)
);
