// SHA core grant, shadow fill and output invariants
module arr_hash_core_checker
  import arr_hash_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      dispatch_core_grant,
    input logic      loader_core_word_valid,
    input logic      loader_core_chain_valid,
    input logic      loader_core_done,
    input logic      next_valid,
    input logic      shadow_ready,
    input logic      start,
    input logic      emit,
    input logic      core_out_valid,
    input logic      core_out_taken,
    input logic      block_done,
    input logic      waiting,
    input hash_job_t job,
    input hash_job_t next_job
);

  logic unused_fields;
  assign unused_fields = ^{job.alg, job.mode, job.source, next_job.alg, next_job.mode,
                           next_job.role};

  assert_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_core_grant |-> !next_valid);

  assert_fill_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (loader_core_word_valid || loader_core_chain_valid || loader_core_done) |->
      next_valid && !shadow_ready);

  assert_output_free :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !core_out_valid || core_out_taken);

  assert_taken_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) core_out_taken |-> core_out_valid);

  // An inner hash is always followed by its own outer block on the same core
  assert_outer_follows_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && (block_done || waiting) && (job.role == ROLE_INNER_LAST) |->
      (next_job.source == SOURCE_OUTER) && (next_job.context_id == job.context_id));

  assert_continue_same_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && (next_job.source == SOURCE_CONTINUE) |-> (next_job.context_id == job.context_id));

endmodule

bind arr_hash_core arr_hash_core_checker checker_inst (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dispatch_core_grant    (dispatch_core_grant),
    .loader_core_word_valid (loader_core_word_valid),
    .loader_core_chain_valid(loader_core_chain_valid),
    .loader_core_done       (loader_core_done),
    .next_valid             (next_valid),
    .shadow_ready           (shadow_ready),
    .start                  (start),
    .emit                   (emit),
    .core_out_valid         (core_out_valid),
    .core_out_taken         (core_out_taken),
    .block_done             (block_done),
    .waiting                (phase == PHASE_WAIT),
    .job                    (job),
    .next_job               (next_job)
);
