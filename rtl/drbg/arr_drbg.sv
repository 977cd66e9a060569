// DRBG unit: entropy intake with its health tests, the CTR_DRBG core, a buffer of random
// words for the IV and PKA consumers, and drbg jobs written out on the DRBG stream. Jobs
// are generated in chunks of CHUNK_BLOCKS blocks, and the random buffer is refilled
// between chunks, so a long job never starves the consumers. A health failure or an
// uninstantiate drops the working state at once, and every later request sees a fault.
module arr_drbg
  import arr_pkg::*;
  import arr_drbg_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Entropy source
    input  logic       entropy_valid,
    output logic       entropy_ready,
    input  logic [7:0] entropy_data,

    // Control from the register port
    input  logic                              host_drbg_cmd_valid,
    input  drbg_cmd_e                         host_drbg_cmd,
    input  logic                              host_drbg_extra_valid,
    input  logic      [    EXTRA_BYTES*8-1:0] host_drbg_extra,
    input  logic      [     RCT_CUTOFF_W-1:0] host_drbg_rct_cutoff,
    input  logic      [     APT_CUTOFF_W-1:0] host_drbg_apt_cutoff,
    input  logic      [RESEED_INTERVAL_W-1:0] host_drbg_reseed_interval,
    input  logic                              host_drbg_zeroize,
    output logic                              drbg_host_instantiated,
    output logic                              drbg_host_health_failed,
    output logic                              drbg_host_busy,

    // Jobs and results
    input  logic      sched_drbg_job_valid,
    output logic      drbg_sched_job_ready,
    input  drbg_job_t sched_drbg_job,
    output logic      drbg_sched_done_valid,
    input  logic      sched_drbg_done_ready,
    output job_done_t drbg_sched_done,

    // DRBG stream writes
    output logic         drbg_dma_wr_cmd_valid,
    input  logic         dma_drbg_wr_cmd_ready,
    output dma_cmd_t     drbg_dma_wr_cmd,
    output logic         drbg_dma_wr_data_valid,
    input  logic         dma_drbg_wr_data_ready,
    output dma_wr_beat_t drbg_dma_wr_data,
    input  logic         dma_drbg_wr_resp_valid,
    output logic         drbg_dma_wr_resp_ready,
    // One command at a time, so the response needs no job or slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_resp_t dma_drbg_wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Random words for IVs and the PKA
    output logic       drbg_rand_valid,
    input  logic       rand_drbg_ready,
    output rand_word_t drbg_rand_word,

    // Health failure report
    output logic       drbg_host_err_valid,
    output err_event_t drbg_host_err
);

  localparam int unsigned RAND_COUNT_W = $clog2(RAND_DEPTH + 1);
  localparam int unsigned JOB_BYTES_W = $clog2(JOB_BYTES_MAX + 1);
  localparam int unsigned STARVE_W = 12;

  // Health tests and startup
  logic health_clear;
  logic health_failed;
  logic health_failed_q;
  logic sample_fire;
  logic startup_active;
  logic [SAMPLE_COUNT_W-1:0] startup_left_q;
  logic core_sample_ready;
  logic abort;
  logic [STARVE_W-1:0] starve_count_q;
  logic rand_good;

  // Commands
  logic cmd_pending_q;
  drbg_cmd_e cmd_q;
  logic extra_q;
  logic [EXTRA_BYTES*8-1:0] extra_data_q;
  logic zeroize_q;
  logic uninstantiate;
  logic drop_command;
  logic instantiate_ready_q;

  // Core
  logic core_req_valid;
  logic core_req_ready;
  core_req_t core_req;
  logic core_out_valid;
  logic core_out_ready;
  logic [127:0] core_out_block;
  logic core_done;
  logic core_instantiated;
  logic core_busy_q;
  logic to_job_q;
  logic pick_command;
  logic pick_refill;
  logic pick_job;
  logic job_wants;
  logic core_free;
  logic refill_last_q;

  // Random buffer
  logic rand_push;
  logic rand_push_ready;
  logic rand_pop_valid;
  logic rand_pop_ready;
  logic [127:0] rand_pop_data;
  logic [RAND_COUNT_W-1:0] rand_count;
  logic rand_flush_q;
  logic rand_low;
  logic usable;

  // Job
  typedef enum logic [2:0] {
    J_IDLE,
    J_WRITE,
    J_RESPONSE,
    J_DONE
  } job_state_e;

  job_state_e job_state_q;
  // The ring is the scheduler's business
  /* verilator lint_off UNUSEDSIGNAL */
  drbg_job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_fault_q;
  status_e job_status_q;
  logic [JOB_BYTES_W-1:0] job_bytes_left_q;
  logic [BLOCK_COUNT_W:0] job_blocks_left_q;
  logic job_size_ok;
  logic job_accept;
  logic [127:0] half_q;
  logic half_valid_q;
  logic beat_needs_two;
  logic beat_ready_to_send;
  logic beat_fire;
  logic beat_valid;
  logic beat_in_ready;
  dma_wr_beat_t beat_data;
  logic cmd_sent_q;
  logic core_job_take;

  // No port offers or takes a transfer until the first edge after reset
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Health tests see every accepted sample
  assign sample_fire = entropy_valid && entropy_ready;
  assign startup_active = (startup_left_q != '0);
  assign entropy_ready = !health_failed && (startup_active || core_sample_ready);

  // A source that stops sending fails no health test, so a wait of 2^STARVE_W - 1 cycles
  // turns the random port to fault words until the next sample is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count_q <= '0;
    end else if (sample_fire || !entropy_ready) begin
      starve_count_q <= '0;
    end else if (starve_count_q != '1) begin
      starve_count_q <= starve_count_q + 1'b1;
    end
  end

  arr_drbg_health health (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (health_clear),
      .rct_cutoff  (host_drbg_rct_cutoff),
      .apt_cutoff  (host_drbg_apt_cutoff),
      .sample_valid(sample_fire),
      .sample_data (entropy_data),
      .failed      (health_failed)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_failed_q <= 1'b0;
    end else begin
      health_failed_q <= health_failed;
    end
  end

  assign drbg_host_err_valid = health_failed && !health_failed_q;
  assign drbg_host_err = '{unit: UNIT_DRBG, code: ST_FAULT_CHECK, ring: '0, job: '0, addr: '0};

  // Commands: one held at a time, a later write replaces a pending one. A failure drops it,
  // or an instantiate still in its start-up samples would clear the failure it just raised.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= 1'b0;
      cmd_q <= DRBG_CMD_UNINSTANTIATE;
      extra_q <= 1'b0;
    end else begin
      if (pick_command || uninstantiate || drop_command || drbg_host_err_valid) begin
        cmd_pending_q <= 1'b0;
      end
      if (host_drbg_cmd_valid) begin
        cmd_pending_q <= 1'b1;
        cmd_q <= host_drbg_cmd;
        extra_q <= host_drbg_extra_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_drbg_cmd_valid) begin
      extra_data_q <= host_drbg_extra;
    end else if (uninstantiate || (pick_command && core_req_ready)) begin
      extra_data_q <= '0;
    end
  end

  // Zeroize is taken a cycle late, so the entropy and random ports it reaches start at a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_q <= 1'b0;
    end else begin
      zeroize_q <= host_drbg_zeroize;
    end
  end

  assign uninstantiate = zeroize_q || (cmd_pending_q && (cmd_q == DRBG_CMD_UNINSTANTIATE));
  assign abort = uninstantiate || health_failed;
  // An instantiate clears a failure, so it must not wait for the abort that failure holds
  assign health_clear = cmd_pending_q && (cmd_q == DRBG_CMD_INSTANTIATE) && !core_busy_q
      && !startup_active && !instantiate_ready_q && !zeroize_q;
  // A reseed of an unusable state has nothing to reseed, so it is dropped
  assign drop_command = cmd_pending_q && (cmd_q == DRBG_CMD_RESEED) && !usable && !core_busy_q;

  // Start-up samples run through the tests before an instantiate uses the source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      startup_left_q <= '0;
    end else if (abort) begin
      startup_left_q <= '0;
    end else if (health_clear) begin
      startup_left_q <= SAMPLE_COUNT_W'(STARTUP_SAMPLES);
    end else if (sample_fire && startup_active) begin
      startup_left_q <= startup_left_q - 1'b1;
    end
  end

  // Core requests: a command, then a low random buffer, then a chunk of the current job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instantiate_ready_q <= 1'b0;
    end else if (abort) begin
      instantiate_ready_q <= 1'b0;
    end else if (health_clear) begin
      instantiate_ready_q <= 1'b1;
    end else if (pick_command) begin
      instantiate_ready_q <= 1'b0;
    end
  end

  assign usable = core_instantiated && !health_failed;
  assign rand_low = (32'(rand_count) + RAND_REFILL_BLOCKS <= RAND_DEPTH);
  assign job_wants = (job_state_q == J_WRITE) && (job_blocks_left_q != '0) && !job_fault_q;
  assign core_free = !core_busy_q && core_req_ready && !cmd_pending_q && usable;
  assign pick_command = !core_busy_q && core_req_ready && cmd_pending_q && !abort
      && (((cmd_q == DRBG_CMD_INSTANTIATE) && instantiate_ready_q && !startup_active)
          || ((cmd_q == DRBG_CMD_RESEED) && usable));

  // Refills and job chunks take turns when both wait, so a busy consumer cannot starve a job
  assign pick_refill = core_free && rand_low && !rand_flush_q && !(job_wants && refill_last_q);
  assign pick_job = core_free && job_wants && !pick_refill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_last_q <= 1'b0;
    end else if (pick_refill || pick_job) begin
      refill_last_q <= pick_refill;
    end
  end
  assign core_req_valid = pick_command || pick_refill || pick_job;

  always_comb begin
    core_req = '0;
    if (pick_command) begin
      core_req.op = (cmd_q == DRBG_CMD_INSTANTIATE) ? CORE_INSTANTIATE : CORE_RESEED;
      core_req.extra = extra_q;
    end else if (pick_refill) begin
      core_req.op = CORE_GENERATE;
      core_req.blocks = BLOCK_COUNT_W'(RAND_REFILL_BLOCKS);
    end else begin
      core_req.op = CORE_GENERATE;
      core_req.blocks = (job_blocks_left_q > (BLOCK_COUNT_W + 1)'(CHUNK_BLOCKS)) ?
          BLOCK_COUNT_W'(CHUNK_BLOCKS) : BLOCK_COUNT_W'(job_blocks_left_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_busy_q <= 1'b0;
      to_job_q <= 1'b0;
    end else if (abort) begin
      core_busy_q <= 1'b0;
    end else if (core_req_valid && core_req_ready) begin
      core_busy_q <= 1'b1;
      to_job_q <= pick_job;
    end else if (core_done) begin
      core_busy_q <= 1'b0;
    end
  end

  arr_drbg_core core (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .reseed_interval(host_drbg_reseed_interval),
      .req_valid      (core_req_valid),
      .req_ready      (core_req_ready),
      .req            (core_req),
      .req_extra      (extra_data_q),
      .sample_valid   (entropy_valid && !health_failed && !startup_active),
      .sample_ready   (core_sample_ready),
      .sample_data    (entropy_data),
      .out_valid      (core_out_valid),
      .out_ready      (core_out_ready),
      .out_block      (core_out_block),
      .done           (core_done),
      .instantiated   (core_instantiated)
  );

  assign drbg_host_instantiated = core_instantiated;
  assign drbg_host_health_failed = health_failed;
  assign drbg_host_busy = core_busy_q || cmd_pending_q || startup_active || (job_state_q != J_IDLE);

  // Random buffer. A fault empties it, and its port then answers with fault words.
  assign rand_push = core_out_valid && !to_job_q;
  assign core_out_ready = to_job_q ? (!half_valid_q || (beat_ready_to_send && beat_in_ready))
                                   : rand_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rand_flush_q <= 1'b0;
    end else begin
      rand_flush_q <= abort || (rand_flush_q && (rand_count != '0));
    end
  end

  arr_fifo #(
      .T    (logic [127:0]),
      .DEPTH(RAND_DEPTH)
  ) rand_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rand_push && !abort),
      .in_ready (rand_push_ready),
      .in_data  (core_out_block),
      .out_valid(rand_pop_valid),
      .out_ready(rand_pop_ready),
      .out_data (rand_pop_data),
      .count    (rand_count)
  );

  assign rand_good = usable && (starve_count_q != '1);
  assign rand_pop_ready = rand_flush_q || abort || (rand_drbg_ready && rand_good);
  assign drbg_rand_valid = alive_q && (!rand_good || (rand_pop_valid && !rand_flush_q));
  assign drbg_rand_word = '{data: rand_good ? rand_pop_data : '0, fault: !rand_good};

  // Jobs, one at a time
  assign job_size_ok = (sched_drbg_job.byte_count != '0)
      && (32'(sched_drbg_job.byte_count) <= JOB_BYTES_MAX);
  assign drbg_sched_job_ready = alive_q && (job_state_q == J_IDLE);
  assign job_accept = sched_drbg_job_valid && drbg_sched_job_ready;

  // Beats carry 32 bytes, the first byte in the lowest lane, so two blocks make a beat
  function automatic logic [127:0] lanes_of(input logic [127:0] block);
    logic [127:0] lanes;
    for (int i = 0; i < 16; i++) begin
      lanes[8*i+:8] = block[127-8*i-:8];
    end
    return lanes;
  endfunction

  assign core_job_take = to_job_q && core_out_valid && core_out_ready;
  assign beat_needs_two = (job_bytes_left_q > JOB_BYTES_W'(16));
  // Once the job has faulted, the rest of its beats leave as zeros without the core
  assign beat_ready_to_send = (job_state_q == J_WRITE) && cmd_sent_q
      && (job_fault_q || (half_valid_q && (!beat_needs_two || core_out_valid && to_job_q)));
  assign beat_valid = beat_ready_to_send && (job_bytes_left_q != '0);
  assign beat_fire = beat_valid && beat_in_ready;

  always_comb begin
    beat_data = '0;
    beat_data.bytes = (job_bytes_left_q >= JOB_BYTES_W'(BEAT_BYTES)) ?
        BEAT_COUNT_W'(BEAT_BYTES) : BEAT_COUNT_W'(job_bytes_left_q);
    beat_data.last = (job_bytes_left_q <= JOB_BYTES_W'(BEAT_BYTES));
    if (!job_fault_q) begin
      beat_data.data = {beat_needs_two ? lanes_of(core_out_block) : 128'h0, lanes_of(half_q)};
    end
  end

  // The beat reaches the port through a slice. Its valid comes from the core's output
  // logic, which leaves too little of the cycle for the DMA side. Job done waits for the
  // write response, so the extra cycle is not seen.
  arr_reg_slice #(
      .T(dma_wr_beat_t)
  ) beat_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat_data),
      .out_valid(drbg_dma_wr_data_valid),
      .out_ready(dma_drbg_wr_data_ready),
      .out_data (drbg_dma_wr_data)
  );

  assign drbg_dma_wr_cmd = '{
          job: job_q.job,
          slot: '0,
          sg_count: '0,
          addr: job_q.dst_addr,
          offset: '0,
          length: job_q.byte_count
      };
  assign drbg_dma_wr_cmd_valid = (job_state_q == J_WRITE) && !cmd_sent_q;
  assign drbg_dma_wr_resp_ready = (job_state_q == J_RESPONSE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= J_IDLE;
      job_fault_q <= 1'b0;
      job_status_q <= ST_SUCCESS;
      job_bytes_left_q <= '0;
      job_blocks_left_q <= '0;
      half_valid_q <= 1'b0;
      cmd_sent_q <= 1'b0;
    end else begin
      unique case (job_state_q)
        J_IDLE: begin
          if (job_accept) begin
            job_fault_q <= 1'b0;
            half_valid_q <= 1'b0;
            cmd_sent_q <= 1'b0;
            job_bytes_left_q <= JOB_BYTES_W'(sched_drbg_job.byte_count);
            job_blocks_left_q <= (BLOCK_COUNT_W + 1)'((32'(sched_drbg_job.byte_count) + 15) >> 4);
            if (!job_size_ok) begin
              job_status_q <= ST_MALFORMED;
              job_state_q  <= J_DONE;
            end else if (!usable) begin
              job_status_q <= ST_FAULT_CHECK;
              job_state_q  <= J_DONE;
            end else begin
              job_state_q <= J_WRITE;
            end
          end
        end
        J_WRITE: begin
          if (drbg_dma_wr_cmd_valid && dma_drbg_wr_cmd_ready) begin
            cmd_sent_q <= 1'b1;
          end
          if (abort || !usable) begin
            job_fault_q <= 1'b1;
          end
          if (core_job_take) begin
            job_blocks_left_q <= job_blocks_left_q - 1'b1;
          end
          if (core_job_take && !half_valid_q) begin
            half_valid_q <= 1'b1;
          end else if (beat_fire) begin
            half_valid_q <= 1'b0;
          end
          if (beat_fire) begin
            job_bytes_left_q <= (job_bytes_left_q > JOB_BYTES_W'(BEAT_BYTES)) ?
                job_bytes_left_q - JOB_BYTES_W'(BEAT_BYTES) : '0;
            if (beat_data.last) begin
              job_state_q <= J_RESPONSE;
            end
          end
        end
        J_RESPONSE: begin
          if (dma_drbg_wr_resp_valid) begin
            job_status_q <= dma_drbg_wr_resp.error ? ST_BUS_ERROR :
                (job_fault_q ? ST_FAULT_CHECK : ST_SUCCESS);
            job_state_q <= J_DONE;
          end
        end
        default: begin
          if (sched_drbg_done_ready) begin
            job_state_q <= J_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= sched_drbg_job;
    end
    if (core_job_take && !half_valid_q) begin
      half_q <= core_out_block;
    end
  end

  assign drbg_sched_done_valid = (job_state_q == J_DONE);
  assign drbg_sched_done = '{
          job: job_q.job,
          status: job_status_q,
          soft_lifetime: 1'b0,
          out_len: (job_status_q == ST_SUCCESS) ? 32'(job_q.byte_count) : 32'd0,
          info: '0
      };

endmodule
