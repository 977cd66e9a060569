// RAM FIFO invariants
module arr_ram_fifo_checker #(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned COUNT_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               out_valid,
    input logic [COUNT_W-1:0] ram_count,
    input logic               skid_valid,
    input logic               read_pending
);

  assert_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ram_count < COUNT_W'(DEPTH));

  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= COUNT_W'(DEPTH));

  assert_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);

  // A read is issued only with the skid entry free for its data
  assert_read_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !skid_valid);

endmodule

bind arr_ram_fifo arr_ram_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) checker_inst (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .out_valid   (out_valid),
    .ram_count   (ram_count),
    .skid_valid  (skid_valid),
    .read_pending(read_pending)
);

bind arr_ram_fifo arr_handshake_checker #(
    .WIDTH(WIDTH)
) handshake_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload(out_data)
);
