// Open-mark responses pair with installs, one release per response
module arr_sa_mark_wait_checker
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            release_valid,
    input logic            waiting_valid,
    input logic [MISS_W:0] responses
);

  assert_release_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> waiting_valid);

  assert_responses_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) responses <= (MISS_W + 1)'(MISS_ENTRIES));

endmodule

bind arr_sa_mark_wait arr_sa_mark_wait_checker checker_inst (
    .clk          (clk),
    .rst_n        (rst_n),
    .release_valid(release_valid),
    .waiting_valid(waiting_valid),
    .responses    (responses_q)
);
