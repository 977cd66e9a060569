// Per-ring reorder. Each ring keeps its jobs in a linked list through the slots in fetch
// order. A ring is queued when its head job turns done, and the walker then takes up
// to four consecutive done jobs with adjacent CQ entries, one per cycle, as a batch for
// the completion writer. A ring stays active from the wake until the walker finds its
// head not done, so it sits in at most one queue and has at most one batch in flight.
// The links live in the job table's SECDED link RAM, read one cycle after each take. A
// link that fails its check ends the batch as lost, and the ring is never walked again.
module arr_sched_reorder
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   append_valid,
    input  logic      [RING_W-1:0] append_ring,
    input  logic      [ JOB_W-1:0] append_job,
    input  logic                   append_contiguous,
    input  logic                   done_valid,
    input  logic      [ JOB_W-1:0] done_job,
    output logic                   link_write_valid,
    output logic      [ JOB_W-1:0] link_write_job,
    output job_link_t              link_write_data,
    output logic                   link_read_valid,
    output logic      [ JOB_W-1:0] link_read_job,
    input  job_link_t              link_read_data,
    input  logic                   link_read_error,
    input  logic                   resume_valid,
    input  logic      [RING_W-1:0] resume_ring,
    output logic                   batch_valid,
    input  logic                   batch_ready,
    output batch_t                 batch
);

  localparam int unsigned RING_INDEX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned BATCH_DEPTH = 4;
  localparam int unsigned BATCH_FIFO_COUNT_W = $clog2(BATCH_DEPTH + 1);
  localparam int unsigned RING_FIFO_COUNT_W = $clog2(NUM_RINGS + 1);

  // Ring lists
  logic [JOB_W-1:0] ring_head[NUM_RINGS];
  logic [JOB_W-1:0] ring_tail[NUM_RINGS];
  logic [NUM_RINGS-1:0] ring_empty;
  logic [NUM_RINGS-1:0] ring_active;

  logic [NUM_RINGS-1:0] ring_lost;
  logic [NUM_JOBS-1:0] job_done;

  logic [RING_INDEX_W-1:0] append_index;
  logic [NUM_RINGS-1:0] wake_match;
  logic [RING_W-1:0] done_ring;
  logic wake;

  // Link read of the last take
  logic follow_q;
  logic lost;
  logic head_contiguous;

  logic wake_out_valid;
  logic wake_out_ready;
  logic [RING_W-1:0] wake_out_ring;
  logic resume_out_valid;
  logic resume_out_ready;
  logic [RING_W-1:0] resume_out_ring;
  logic wake_in_ready;
  logic resume_in_ready;
  logic [RING_FIFO_COUNT_W-1:0] wake_count;
  logic [RING_FIFO_COUNT_W-1:0] resume_count;
  logic resume_first;

  logic walk_valid;
  logic [RING_W-1:0] walk_ring;
  logic [BATCH_COUNT_W-1:0] walk_count;
  logic [BATCH_MAX-1:0][JOB_W-1:0] walk_jobs;
  logic [RING_INDEX_W-1:0] walk_index;
  logic [JOB_W-1:0] walk_job;
  logic walk_job_done;
  logic take;
  logic finish;
  logic release_ring;
  logic start;
  logic start_resume;
  logic [RING_W-1:0] start_ring;

  batch_t walk_batch;
  logic batch_push;
  logic batch_in_ready;
  logic [BATCH_FIFO_COUNT_W-1:0] batch_count;

  assign append_index = append_ring[RING_INDEX_W-1:0];

  // Wake a ring whose head just turned done. Heads of listed rings are distinct slots, so
  // at most one ring matches.
  always_comb begin
    done_ring = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      wake_match[ring] = !ring_active[ring] && !ring_empty[ring] && !ring_lost[ring] &&
          (ring_head[ring] == done_job);
      if (wake_match[ring]) begin
        done_ring = RING_W'(ring);
      end
    end
  end

  assign wake = done_valid && (wake_match != '0);

  arr_fifo #(
      .T    (logic [RING_W-1:0]),
      .DEPTH(NUM_RINGS)
  ) wake_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wake),
      .in_ready (wake_in_ready),
      .in_data  (done_ring),
      .out_valid(wake_out_valid),
      .out_ready(wake_out_ready),
      .out_data (wake_out_ring),
      .count    (wake_count)
  );

  arr_fifo #(
      .T    (logic [RING_W-1:0]),
      .DEPTH(NUM_RINGS)
  ) resume_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resume_valid),
      .in_ready (resume_in_ready),
      .in_data  (resume_ring),
      .out_valid(resume_out_valid),
      .out_ready(resume_out_ready),
      .out_data (resume_out_ring),
      .count    (resume_count)
  );

  // Walker step
  // After a take with a successor the head comes from the link RAM. A walk never finishes
  // on a take, so the link read always belongs to the ring being walked.
  assign walk_index = walk_ring[RING_INDEX_W-1:0];
  assign lost = follow_q && link_read_error;
  assign walk_job = follow_q ? link_read_data.next : ring_head[walk_index];
  assign head_contiguous = follow_q && link_read_data.contiguous;

  // A done report in this very cycle counts, or the wake for it would be lost
  assign walk_job_done = job_done[walk_job[JOB_INDEX_W-1:0]] || (done_valid && (done_job == walk_job));

  assign take = walk_valid
      && !ring_empty[walk_index]
      && !ring_lost[walk_index]
      && !lost
      && (walk_count < BATCH_COUNT_W'(BATCH_MAX))
      && walk_job_done
      && ((walk_count == '0) || head_contiguous);
  assign finish = walk_valid && !take;
  assign release_ring = finish && (walk_count == '0);

  assign link_read_valid = take && (walk_job != ring_tail[walk_index]);
  assign link_read_job = walk_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
    end else begin
      follow_q <= link_read_valid;
    end
  end

  always_comb begin
    walk_batch = '0;
    walk_batch.ring = walk_ring;
    walk_batch.jobs = walk_jobs;
    walk_batch.count = walk_count;
    walk_batch.lost = lost;
    if (take) begin
      walk_batch.jobs[walk_count[1:0]] = walk_job;
      walk_batch.count = walk_count + 1'b1;
    end
  end

  assign batch_push = finish && (walk_batch.count != '0);

  // Next ring to walk. A new walk needs a reserved place in the batch FIFO, and a lost
  // ring is walked only to release it.
  assign start = (!walk_valid || finish)
      && (wake_out_valid || resume_out_valid)
      && ((32'(batch_count) + 32'(batch_push)) < BATCH_DEPTH);
  assign start_resume = resume_out_valid && (resume_first || !wake_out_valid);
  assign start_ring = start_resume ? resume_out_ring : wake_out_ring;
  assign resume_out_ready = start && start_resume;
  assign wake_out_ready = start && !start_resume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid   <= 1'b0;
      walk_count   <= '0;
      resume_first <= 1'b0;
    end else begin
      if (start) begin
        walk_valid   <= 1'b1;
        walk_count   <= '0;
        resume_first <= !start_resume;
      end else if (finish) begin
        walk_valid <= 1'b0;
        walk_count <= '0;
      end else if (take) begin
        walk_count <= walk_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_ring <= start_ring;
    end
    if (take) begin
      walk_jobs[walk_count[1:0]] <= walk_job;
    end
  end

  // List heads and tails. A take of the tail while the ring appends makes the new job the
  // head, and that job's contiguity is then not known, so the batch ends there.
  always_ff @(posedge clk) begin
    if (append_valid) begin
      if (ring_empty[append_index]) begin
        ring_head[append_index] <= append_job;
      end
      ring_tail[append_index] <= append_job;
    end
    if (follow_q && !lost) begin
      ring_head[walk_index] <= link_read_data.next;
    end
    if (take && (walk_job == ring_tail[walk_index]) && append_valid &&
        (append_index == walk_index)) begin
      ring_head[walk_index] <= append_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_empty  <= '1;
      ring_active <= '0;
      ring_lost   <= '0;
    end else begin
      if (lost) begin
        ring_lost[walk_index] <= 1'b1;
      end
      if (append_valid) begin
        ring_empty[append_index] <= 1'b0;
      end
      if (take && (walk_job == ring_tail[walk_index])
          && !(append_valid && (append_index == walk_index))) begin
        ring_empty[walk_index] <= 1'b1;
      end
      if (wake) begin
        ring_active[done_ring[RING_INDEX_W-1:0]] <= 1'b1;
      end
      if (release_ring) begin
        ring_active[walk_index] <= 1'b0;
      end
    end
  end

  // Slot links, written into the tail's word when a job joins a listed ring
  assign link_write_valid = append_valid && !ring_empty[append_index];
  assign link_write_job   = ring_tail[append_index];
  assign link_write_data  = '{next: append_job, contiguous: append_contiguous};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_done <= '0;
    end else begin
      if (done_valid) begin
        job_done[done_job[JOB_INDEX_W-1:0]] <= 1'b1;
      end
      if (take) begin
        job_done[walk_job[JOB_INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Batches for the completion writer
  arr_fifo #(
      .T    (batch_t),
      .DEPTH(BATCH_DEPTH)
  ) batch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (batch_push),
      .in_ready (batch_in_ready),
      .in_data  (walk_batch),
      .out_valid(batch_valid),
      .out_ready(batch_ready),
      .out_data (batch),
      .count    (batch_count)
  );

endmodule
