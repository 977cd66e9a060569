// Lookup invariants: one action per decision, pins never go negative, locks stay unique
module arr_sa_lookup_checker
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    do_park,
    input logic                    do_done,
    input logic                    do_hit,
    input logic                    do_allocate,
    input logic                    b_complete,
    input logic                    free_found,
    input logic                    rearm,
    input logic                    rearm_entry_active,
    input logic                    rearm_at_head,
    input logic                    unpin_valid,
    input logic                    unpin_pinned,
    input logic                    hit_reserved_filling,
    input logic [MISS_ENTRIES-1:0] lock_match,
    input logic                    replay_end,
    input logic                    replay_park_empty,
    input logic                    scrub_issue,
    input logic                    read_set_valid,
    input logic                    scrub_done,
    input logic                    scrub_error
);

  assert_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {do_park, do_done, do_hit, do_allocate}
  ));

  // The completion computed without the poison bit matches the action taken
  assert_complete_is_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_complete == (do_park || do_done || do_hit || do_allocate));

  assert_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) do_allocate && !rearm |-> free_found);

  // A replay takes back only its own entry, which is either still the replay queue head
  // or has already ended
  assert_rearm_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rearm |-> rearm_at_head || !rearm_entry_active);

  assert_unpin_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) unpin_valid |-> unpin_pinned);

  // A way reserved by a filling miss never takes a new pin
  assert_no_hit_on_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) do_hit |-> !hit_reserved_filling);

  assert_one_lock :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lock_match));

  assert_replay_drained :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> replay_park_empty);

  // A scrub read never takes the RAMs from a lookup
  assert_scrub_in_idle_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_issue |-> !read_set_valid);

  // Only words with an error are reported
  assert_scrub_reports_error :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_done |-> scrub_error);

endmodule

bind arr_sa_lookup arr_sa_lookup_checker checker_inst (
    .clk                 (clk),
    .rst_n               (rst_n),
    .do_park             (do_park),
    .do_done             (do_done),
    .do_hit              (do_hit),
    .do_allocate         (do_allocate),
    .b_complete          (b_complete),
    .free_found          (free_found),
    .rearm               (rearm),
    .rearm_entry_active  (entry_active_q[b_q.replay_id]),
    .rearm_at_head       (replay_valid && replay_id == b_q.replay_id),
    .unpin_valid         (unpin_valid_q),
    .unpin_pinned        (pins_q[unpin_entry_q] != '0),
    .hit_reserved_filling(way_filling[hit_way]),
    .lock_match          (lock_match),
    .replay_end          (replay_end),
    .replay_park_empty   (!park_out_valid[replay_id]),
    .scrub_issue         (scrub_issue),
    .read_set_valid      (read_set_valid),
    .scrub_done          (scrub_done),
    .scrub_error         ((scrub_result.corrected != '0) || scrub_result.uncorrectable)
);
