// ECC load rules: one load at a time, single-cycle done pulses, a faulty word ends the load
module arr_pka_ecc_load_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       idle,
    input logic       curve_start,
    input logic       curve_done,
    input logic       random_start,
    input logic [2:0] random_count,
    input logic       random_done,
    input logic       random_fault,
    input logic       rand_valid,
    input logic       rand_ready,
    input logic       rand_fault,
    input logic       mem_write_valid
);

  assert_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (curve_start || random_start) |-> idle);

  assert_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(curve_start && random_start));

  assert_random_count :
  assert property (@(posedge clk) disable iff (!rst_n) random_start |-> random_count != '0);

  assert_curve_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) curve_done |=> !curve_done);

  assert_random_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) random_done |=> !random_done);

  // A word is taken only after its low half was written, and a faulty one ends the load
  assert_ready_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rand_ready |-> !idle);

  assert_fault_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rand_valid && rand_ready && rand_fault) |=> (random_done && random_fault));

  assert_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mem_write_valid |-> !idle);

endmodule

bind arr_pka_ecc_load arr_pka_ecc_load_checker checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .idle           (state == STATE_IDLE),
    .curve_start    (curve_start),
    .curve_done     (curve_done),
    .random_start   (random_start),
    .random_count   (random_count),
    .random_done    (random_done),
    .random_fault   (random_fault),
    .rand_valid     (rand_valid),
    .rand_ready     (rand_ready),
    .rand_fault     (rand_word.fault),
    .mem_write_valid(mem_write.valid)
);
