// Lane output order and write response accounting of one egress
module arr_esp_egress_checker
  import arr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          out_valid,
    // Only the beat kind and packet number are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_out_t                     out_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          job_valid,
    input logic      [LANE_PACKET_W-1:0] head_packet,
    input logic                          in_data_phase,
    input logic                          in_tag_phase,
    input logic                          cmd_valid,
    input logic                          cmd_issued
);

  // The lane returns packets in the order they were fed
  assert_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (in_data_phase || in_tag_phase) |->
      job_valid && out_block.packet == head_packet);

  assert_data_not_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && in_data_phase |-> !out_block.tag_beat);

  assert_tag_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && in_tag_phase |-> out_block.tag_beat);

  assert_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_issued |-> !cmd_valid);

endmodule

bind arr_esp_egress arr_esp_egress_checker checker_inst (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_valid    (out_valid),
    .out_block    (out_block),
    .job_valid    (job_valid),
    .head_packet  (head.packet),
    .in_data_phase(state == EGRESS_DATA),
    .in_tag_phase (state == EGRESS_TAG),
    .cmd_valid    (cmd_valid),
    .cmd_issued   (cmd_issued)
);
