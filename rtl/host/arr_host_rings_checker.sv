// Slot and in-flight accounting invariants
module arr_host_rings_checker
  import arr_pkg::*;
  import arr_host_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic    [INFLIGHT_W-1:0] in_flight      [NUM_RINGS],
    input logic    [INFLIGHT_W-1:0] shared_used,
    input logic    [ NUM_RINGS-1:0] ring_can_fetch,
    input logic    [ NUM_RINGS-1:0] reset_busy,
    input logic                     issue_valid,
    // Ring numbers stay below NUM_RINGS
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [    RING_W-1:0] issue_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [   BURST_W-1:0] issue_count,
    input logic                     retire_valid_s1,
    // Only the ring and count of a retire are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t                  retire_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SHARED_SLOTS = NUM_JOBS - RING_OWNED_SLOTS * NUM_RINGS;
  localparam int unsigned RING_IDX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  int unsigned total_in_flight;
  int unsigned shared_expected;
  int unsigned shared_expected_q;

  always_comb begin
    total_in_flight = 0;
    shared_expected = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      total_in_flight += 32'(in_flight[r]);
      if (32'(in_flight[r]) > RING_OWNED_SLOTS) begin
        shared_expected += 32'(in_flight[r]) - RING_OWNED_SLOTS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_expected_q <= 0;
    end else begin
      shared_expected_q <= shared_expected;
    end
  end

  // The scheduler free list never runs dry
  assert_total_slots :
  assert property (@(posedge clk) disable iff (!rst_n) total_in_flight <= NUM_JOBS);

  assert_shared_slots :
  assert property (@(posedge clk) disable iff (!rst_n) shared_expected <= SHARED_SLOTS);

  // The shared count follows the in-flight counts one cycle late
  assert_shared_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(shared_used) == shared_expected_q);

  assert_issue_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> ring_can_fetch[issue_ring[RING_IDX_W-1:0]] && issue_count != '0 &&
      32'(issue_count) <= MAX_BURST);

  assert_retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid_s1 |-> 32'(retire_s1.count) <= 32'(in_flight[retire_s1.ring[RING_IDX_W-1:0]]));

  assert_no_issue_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !reset_busy[issue_ring[RING_IDX_W-1:0]]);

endmodule

bind arr_host_rings arr_host_rings_checker #(
    .NUM_RINGS(NUM_RINGS),
    .NUM_JOBS (NUM_JOBS)
) checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_flight      (in_flight),
    .shared_used    (shared_used),
    .ring_can_fetch (ring_can_fetch),
    .reset_busy     (reset_busy),
    .issue_valid    (issue_valid),
    .issue_ring     (issue_ring),
    .issue_count    (issue_count),
    .retire_valid_s1(retire_valid_s1),
    .retire_s1      (retire_s1)
);
