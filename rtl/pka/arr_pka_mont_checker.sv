// Montgomery lane rules: command sizes, squaring commands and the narrow top words
module arr_pka_mont_checker
  import arr_pka_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic                          cmd_square,
    input logic                          cmd_narrow,
    input word_addr_t                    cmd_a,
    input word_addr_t                    cmd_b,
    input logic       [WORD_COUNT_W-1:0] cmd_rows,
    input logic       [WORD_COUNT_W-1:0] cmd_cols,
    input logic                          top_read_s1,
    input logic                          pair_read,
    input logic                          last_row,
    input logic       [      WORD_W-1:0] mem_data_b,
    input logic       [      WORD_W-1:0] mem_data_n
);

  // Column 1 must exist for the quotient loop, and the accumulator holds 127 words
  assert_cmd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && cmd_ready) |-> (cmd_cols >= WORD_COUNT_W'(3) && cmd_rows != '0
      && cmd_cols < WORD_COUNT_W'(127)));

  // A squaring reads A through the B port, and its row count equals its column count so that
  // row i meets its own a_i in column i
  assert_square_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && cmd_ready && cmd_square) |-> (cmd_a == cmd_b && cmd_narrow
      && cmd_rows == cmd_cols));

  // Narrow mode: the top word of B is 0 or 1 and that of N zero
  assert_narrow_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_read_s1 |-> (mem_data_b <= WORD_W'(1) && mem_data_n == '0));

  // The last row writes one word a cycle to memory, so it never issues a pair
  assert_no_pair_in_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) pair_read |-> !last_row);

endmodule

bind arr_pka_mont arr_pka_mont_checker checker_inst (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd_square (cmd.square),
    .cmd_narrow (cmd.narrow),
    .cmd_a      (cmd.a),
    .cmd_b      (cmd.b),
    .cmd_rows   (cmd.rows),
    .cmd_cols   (cmd.cols),
    .top_read_s1(top_read_s1),
    .pair_read  (pair_read),
    .last_row   (last_row),
    .mem_data_b (mem_data_b),
    .mem_data_n (mem_data_n)
);
