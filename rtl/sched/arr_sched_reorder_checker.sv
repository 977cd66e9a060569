// Reorder queues never overflow and a ring is walked once at a time
module arr_sched_reorder_checker
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned RING_COUNT_W = 7
) (
    // A reduced build uses only the low bits of slot and ring numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wake,
    input logic                     wake_in_ready,
    input logic [       RING_W-1:0] done_ring,
    input logic                     resume_valid,
    input logic                     resume_in_ready,
    input logic [       RING_W-1:0] resume_ring,
    input logic                     batch_push,
    input logic                     batch_in_ready,
    input logic                     walk_valid,
    input logic [       RING_W-1:0] walk_ring,
    input logic [BATCH_COUNT_W-1:0] walk_count,
    input logic                     release_ring,
    input logic [    NUM_RINGS-1:0] ring_active,
    input logic [ RING_COUNT_W-1:0] wake_count,
    input logic [ RING_COUNT_W-1:0] resume_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RING_INDEX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  assert_wake_room :
  assert property (@(posedge clk) disable iff (!rst_n) wake |-> wake_in_ready);

  assert_resume_room :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |-> resume_in_ready);

  assert_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_in_ready);

  assert_walk_count :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> walk_count <= BATCH_COUNT_W'(BATCH_MAX));

  assert_walk_active :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> ring_active[walk_ring[RING_INDEX_W-1:0]]);

  assert_resume_active :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |-> ring_active[resume_ring[RING_INDEX_W-1:0]]);

  assert_wake_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) wake |-> !ring_active[done_ring[RING_INDEX_W-1:0]]);

  // Each ring sits in at most one of the two queues
  assert_ring_queues_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wake_count) + 32'(resume_count) <= NUM_RINGS);

  assert_release_walked :
  assert property (@(posedge clk) disable iff (!rst_n) release_ring |-> walk_valid && walk_count == '0);

endmodule

bind arr_sched_reorder arr_sched_reorder_checker #(
    .NUM_RINGS   (NUM_RINGS),
    .RING_COUNT_W(RING_FIFO_COUNT_W)
) checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .wake           (wake),
    .wake_in_ready  (wake_in_ready),
    .done_ring      (done_ring),
    .resume_valid   (resume_valid),
    .resume_in_ready(resume_in_ready),
    .resume_ring    (resume_ring),
    .batch_push     (batch_push),
    .batch_in_ready (batch_in_ready),
    .walk_valid     (walk_valid),
    .walk_ring      (walk_ring),
    .walk_count     (walk_count),
    .release_ring   (release_ring),
    .ring_active    (ring_active),
    .wake_count     (wake_count),
    .resume_count   (resume_count)
);
