// Montgomery lane rules: command sizes, result range and one accumulator write a cycle
module arr_pka_mont_checker
  import arr_pka_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic [WORD_COUNT_W-1:0] cmd_rows,
    input logic [WORD_COUNT_W-1:0] cmd_cols,
    input logic                    top_valid,
    input logic                    top_last_row,
    input logic [             1:0] top_word,
    input logic                    column_result
);

  // Column 1 must exist for the quotient loop, and the accumulator holds 127 words
  assert_cmd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && cmd_ready) |-> (cmd_cols >= WORD_COUNT_W'(3) && cmd_rows != '0
      && cmd_cols < WORD_COUNT_W'(127)));

  // A final result is below 2N < 2^(64 cols), so nothing is left above the last word
  assert_result_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (top_valid && top_last_row) |-> top_word == '0);

  // The top stage and the column stage never write in the same cycle
  assert_one_result_word :
  assert property (@(posedge clk) disable iff (!rst_n) !(top_valid && column_result));

endmodule

bind arr_pka_mont arr_pka_mont_checker checker_inst (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_rows     (cmd.rows),
    .cmd_cols     (cmd.cols),
    .top_valid    (top_valid),
    .top_last_row (top_last_row),
    .top_word     (top_word),
    .column_result(column_result)
);
