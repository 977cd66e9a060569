// DRBG job count and output rules
module arr_drbg_checker
  import arr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       entropy_ready,
    input logic       health_failed,
    input logic       sched_drbg_job_valid,
    input logic       drbg_sched_job_ready,
    input logic       drbg_sched_done_valid,
    input logic       sched_drbg_done_ready,
    input logic       drbg_rand_valid,
    input rand_word_t drbg_rand_word,
    input logic       usable
);

  logic [1:0] open_jobs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_jobs <= '0;
    end else begin
      open_jobs <= open_jobs + 2'(sched_drbg_job_valid && drbg_sched_job_ready)
          - 2'(drbg_sched_done_valid && sched_drbg_done_ready);
    end
  end

  // One job at a time, each completed once
  assert_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) open_jobs <= 2'd1);

  assert_done_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) drbg_sched_done_valid |-> open_jobs == 2'd1);

  // A failed source is never sampled, and nothing random leaves an unusable state
  assert_no_sample_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) health_failed |-> !entropy_ready);

  assert_fault_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      drbg_rand_valid && !usable |-> drbg_rand_word.fault && (drbg_rand_word.data == '0));

  assert_good_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      drbg_rand_valid && usable |-> !drbg_rand_word.fault);

endmodule

bind arr_drbg arr_drbg_checker checker_inst (
    .clk                  (clk),
    .rst_n                (rst_n),
    .entropy_ready        (entropy_ready),
    .health_failed        (health_failed),
    .sched_drbg_job_valid (sched_drbg_job_valid),
    .drbg_sched_job_ready (drbg_sched_job_ready),
    .drbg_sched_done_valid(drbg_sched_done_valid),
    .sched_drbg_done_ready(sched_drbg_done_ready),
    .drbg_rand_valid      (drbg_rand_valid),
    .drbg_rand_word       (drbg_rand_word),
    .usable               (rand_good)
);

bind arr_drbg arr_handshake_checker #(
    .WIDTH($bits(job_done_t))
) done_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (drbg_sched_done_valid),
    .ready  (sched_drbg_done_ready),
    .payload(drbg_sched_done)
);

bind arr_drbg arr_handshake_checker #(
    .WIDTH($bits(dma_wr_beat_t)),
    .CHANNELS(2)
) dma_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({drbg_dma_wr_cmd_valid, drbg_dma_wr_data_valid}),
    .ready  ({dma_drbg_wr_cmd_ready, dma_drbg_wr_data_ready}),
    .payload({$bits(dma_wr_beat_t)'(drbg_dma_wr_cmd), drbg_dma_wr_data})
);
