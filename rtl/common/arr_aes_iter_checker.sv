// Iterative AES handshake rules
module arr_aes_iter_checker (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done
);

  logic [4:0] busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= '0;
    end else begin
      busy_cycles <= busy ? busy_cycles + 1'b1 : '0;
    end
  end

  assert_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  assert_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  assert_start_takes :
  assert property (@(posedge clk) disable iff (!rst_n) (start && !busy) |=> busy);

  assert_rounds_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= 5'd14);

endmodule

bind arr_aes_iter arr_aes_iter_checker checker_inst (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
