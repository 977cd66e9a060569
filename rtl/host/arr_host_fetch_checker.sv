// Descriptor return invariants
module arr_host_fetch_checker
  import arr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic data_accept,
    input logic data_last,
    input logic meta_valid,
    input logic second_half,
    input logic last_of_command,
    input logic r1_valid,
    input logic desc_in_ready,
    input logic commit,
    input logic gap
);

  // Every beat belongs to an issued read, and last marks its final beat
  assert_data_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) data_accept |-> meta_valid);

  assert_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_accept |-> (data_last == (second_half && last_of_command)));

  assert_desc_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> desc_in_ready);

  assert_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> gap);

endmodule

bind arr_host_fetch arr_host_fetch_checker checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .data_accept    (data_accept),
    .data_last      (dma_host_rd_data.last),
    .meta_valid     (meta_valid),
    .second_half    (second_half),
    .last_of_command(last_of_command),
    .r1_valid       (r1_valid),
    .desc_in_ready  (desc_in_ready),
    .commit         (commit),
    .gap            (gap)
);
