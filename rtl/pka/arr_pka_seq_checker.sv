// Sequencer rules: stack bounds, loop counters and the unit handshakes
module arr_pka_seq_checker
  import arr_pka_pkg::*;
#(
    parameter int unsigned LOOP_PTR_W = 2,
    parameter int unsigned CALL_PTR_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    running,
    input logic                    step,
    input logic                    stack_error,
    input logic [  LOOP_PTR_W-1:0] loop_depth,
    input logic [  CALL_PTR_W-1:0] call_depth,
    input logic [LOOP_COUNT_W-1:0] loop_top_count,
    input logic                    loop_count_top,
    input logic                    loop_push,
    input logic [             1:0] lane_cmd_valid,
    input logic [             1:0] lane_cmd_ready,
    input logic                    add_cmd_valid,
    input logic                    add_cmd_ready,
    input logic                    start_valid,
    input logic                    start_ready,
    input logic                    done_valid,
    input logic                    halt_step,
    input logic                    swap
);

  // Stacks stay within their depth
  assert_loop_depth :
  assert property (@(posedge clk) disable iff (!rst_n) loop_depth <= LOOP_PTR_W'(LOOP_DEPTH));

  assert_call_depth :
  assert property (@(posedge clk) disable iff (!rst_n) call_depth <= CALL_PTR_W'(CALL_DEPTH));

  // An open loop has at least one pass left, and a pass back costs exactly one count
  assert_loop_count_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (running && loop_depth != '0) |-> loop_top_count != '0);

  assert_loop_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step && !stack_error && loop_count_top && !loop_push) |=>
      loop_top_count == $past(
      loop_top_count
  ) - 1'b1);

  // A stack error ends the routine at once
  assert_error_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step && stack_error) |=> (!running && done_valid));

  // Units take every command the sequencer offers in the same cycle
  assert_lane0_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lane_cmd_valid[0] |-> lane_cmd_ready[0]);

  assert_lane1_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lane_cmd_valid[1] |-> lane_cmd_ready[1]);

  assert_adder_taken :
  assert property (@(posedge clk) disable iff (!rst_n) add_cmd_valid |-> add_cmd_ready);

  // Lane 1 starts alone only one cycle after lane 0 started alone
  assert_lane1_paired :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_cmd_valid == 2'b10) |-> $past(
      lane_cmd_valid == 2'b01
  ));

  // One routine at a time
  assert_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (start_valid && start_ready) |-> !running);

  // The ladder swap bit is cleared before any routine ends, so results sit in their own slots
  assert_swap_clear_at_halt :
  assert property (@(posedge clk) disable iff (!rst_n) halt_step |-> !swap);

  assert_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

endmodule

bind arr_pka_seq arr_pka_seq_checker #(
    .LOOP_PTR_W(LOOP_PTR_W),
    .CALL_PTR_W(CALL_PTR_W)
) checker_inst (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (running),
    .step          (step),
    .stack_error   (stack_error),
    .loop_depth    (loop_depth),
    .call_depth    (call_depth),
    .loop_top_count(loop_top.count),
    .loop_count_top(loop_count_top),
    .loop_push     (loop_push),
    .lane_cmd_valid(lane_cmd_valid),
    .lane_cmd_ready(lane_cmd_ready),
    .add_cmd_valid (add_cmd_valid),
    .add_cmd_ready (add_cmd_ready),
    .start_valid   (start_valid),
    .start_ready   (start_ready),
    .done_valid    (done_valid),
    .halt_step     (step && instr.opcode == OP_HALT),
    .swap          (swap)
);
