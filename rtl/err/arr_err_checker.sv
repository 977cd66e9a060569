// Scrub and injection rules of the error manager
module arr_err_checker
  import arr_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    err_sched_scrub_valid,
    input logic    err_sa_scrub_valid,
    input logic    err_sched_inject_info_valid,
    input logic    err_sched_inject_result_valid,
    input logic    err_sa_inject_valid,
    input logic    inject_armed_q,
    input logic    err_host_err_valid,
    input status_e err_host_err_code
);

  assert_one_scrub_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(err_sched_scrub_valid && err_sa_scrub_valid));

  assert_one_injection :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {err_sched_inject_info_valid, err_sched_inject_result_valid, err_sa_inject_valid}
  ));

  // A request goes out only in the cycle after the arm bit was taken
  assert_injection_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_sched_inject_info_valid || err_sched_inject_result_valid || err_sa_inject_valid) |->
      inject_armed_q);

  assert_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_host_err_valid |-> err_host_err_code inside {ST_UNCORRECTABLE, ST_TIMEOUT, ST_FAULT_CHECK});

endmodule

bind arr_err arr_err_checker checker_inst (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .err_sched_scrub_valid        (err_sched_scrub_valid),
    .err_sa_scrub_valid           (err_sa_scrub_valid),
    .err_sched_inject_info_valid  (err_sched_inject_info_valid),
    .err_sched_inject_result_valid(err_sched_inject_result_valid),
    .err_sa_inject_valid          (err_sa_inject_valid),
    .inject_armed_q               (inject_armed_q),
    .err_host_err_valid           (err_host_err_valid),
    .err_host_err_code            (err_host_err.code)
);

bind arr_err arr_handshake_checker #(
    .WIDTH   (SCRUB_ADDR_W),
    .CHANNELS(2)
) scrub_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({err_sched_scrub_valid, err_sa_scrub_valid}),
    .ready  ({sched_err_scrub_ready, sa_err_scrub_ready}),
    .payload({err_sched_scrub_addr, err_sa_scrub_addr})
);
