// Adder rules: scratch writes belong to a first pass, result writes to a second
module arr_pka_addsub_checker (
    input logic clk,
    input logic rst_n,
    input logic scanning,
    input logic selecting,
    input logic scratch_write,
    input logic select_landing,
    input logic result_write,
    input logic busy
);

  assert_scratch_write_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) scratch_write |-> scanning);

  assert_result_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) result_write |-> $past(
      selecting
  ) && select_landing);

  assert_busy_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n) result_write |-> busy);

endmodule

bind arr_pka_addsub arr_pka_addsub_checker checker_inst (
    .clk           (clk),
    .rst_n         (rst_n),
    .scanning      (state == STATE_SCAN),
    .selecting     (state == STATE_SELECT),
    .scratch_write (scratch_write),
    .select_landing(select_landing),
    .result_write  (mem_write.valid),
    .busy          (busy)
);
