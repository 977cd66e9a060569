// Engine watchdog of the job table. Each slot keeps the tick at which its job was handed
// to an engine class, and a scan pointer visits one slot per cycle to compare its age
// with the class limit. An expired job is offered to the done arbiter as a timeout, and
// the unit's own done for it is dropped when it comes later. The slot stays held until
// then, and the host keeps counting it against its ring, so no new job can take it.
module arr_sched_wdog
  import arr_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 256
) (
    input logic clk,
    input logic rst_n,

    input logic                                         tick,
    input logic [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] limit,

    input logic              alloc_valid,
    input logic [ JOB_W-1:0] alloc_job,
    input logic [RING_W-1:0] alloc_ring,

    input logic             lookup_valid,
    input logic [JOB_W-1:0] lookup_job,
    input logic             hit_valid,
    input logic [JOB_W-1:0] hit_job,
    input logic             pka_valid,
    input logic [JOB_W-1:0] pka_job,
    input logic             drbg_valid,
    input logic [JOB_W-1:0] drbg_job,
    input logic             hash_valid,
    input logic [JOB_W-1:0] hash_job,

    output logic             timeout_valid,
    input  logic             timeout_ready,
    output logic [JOB_W-1:0] timeout_job,

    input  logic             done_valid,
    input  logic [JOB_W-1:0] done_job,
    input  logic             done_timeout,
    output logic             done_drop,

    input  logic              retire_free_valid,
    input  logic [ JOB_W-1:0] retire_free_job,
    input  logic [RING_W-1:0] retire_free_ring,
    output logic              free_valid,
    output logic [ JOB_W-1:0] free_job,
    output logic              slot_valid,
    output logic [RING_W-1:0] slot_ring,
    output logic              slot_release,

    input logic             dma_timeout_valid,
    input logic [JOB_W-1:0] dma_timeout_job,

    output logic                   engine_timeout_valid,
    output logic                   report_valid,
    output err_event_t             report,
    output logic       [  JOB_W:0] held_count,
    output logic                   dma_timeout_abandoned
);

  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  // Slot state
  logic [NUM_JOBS-1:0] armed_q;
  logic [NUM_JOBS-1:0] abandoned_q;
  logic [NUM_JOBS-1:0] held_q;
  logic [NUM_JOBS-1:0][WDOG_LIMIT_W-1:0] stamp_q;
  wdog_class_e [NUM_JOBS-1:0] class_q;
  logic [WDOG_LIMIT_W-1:0] now_q;

  // Scan pipeline
  logic [JOB_INDEX_W-1:0] scan_q;
  logic [JOB_INDEX_W-1:0] scan_job_s1;
  logic scan_armed_s1;
  logic scan_release_s1;
  logic [WDOG_LIMIT_W-1:0] scan_stamp_s1;
  wdog_class_e scan_class_s1;
  logic [WDOG_LIMIT_W-1:0] scan_limit;
  logic [WDOG_LIMIT_W-1:0] scan_elapsed;
  logic scan_expired_s2;
  logic [JOB_INDEX_W-1:0] scan_job_s2;
  wdog_class_e scan_class_s2;
  logic [RING_W-1:0] scan_ring_s1;
  logic [RING_W-1:0] scan_ring_s2;
  logic request_capture;
  wdog_class_e request_class_q;
  logic [RING_W-1:0] request_ring_q;

  // Done and free decisions
  logic timeout_accept;
  logic late_done;
  logic retire_held;
  logic release_valid;

  // Ring lookup
  logic ring_read_enable;
  logic [JOB_INDEX_W-1:0] ring_read_addr;
  logic [RING_W-1:0] ring_read_data;
  logic dma_report_q;
  logic [JOB_W-1:0] dma_report_job_q;

  function automatic unit_e class_unit(input wdog_class_e class_value);
    unique case (class_value)
      WDOG_ESP: return UNIT_ESP;
      WDOG_SA: return UNIT_SA;
      WDOG_PKA: return UNIT_PKA;
      WDOG_DRBG: return UNIT_DRBG;
      default: return UNIT_HASH;
    endcase
  endfunction

  // Watchdog time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (tick) begin
      now_q <= now_q + 1'b1;
    end
  end

  // A timeout counts only while its slot is still armed, and a done of an abandoned slot
  // is the unit letting go of the job
  assign timeout_accept = done_valid && done_timeout && armed_q[done_job[JOB_INDEX_W-1:0]];
  assign late_done = done_valid && !done_timeout && abandoned_q[done_job[JOB_INDEX_W-1:0]];
  assign done_drop = (done_valid && done_timeout && !timeout_accept) || late_done;

  // Dispatch stamps. A hit moves an armed ESP job from the SA limit to the lane limit and
  // must not rearm a job that has already timed out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      abandoned_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (done_valid && done_job == JOB_W'(slot)) begin
          armed_q[slot] <= 1'b0;
          if (timeout_accept) begin
            abandoned_q[slot] <= 1'b1;
          end else if (late_done) begin
            abandoned_q[slot] <= 1'b0;
          end
        end else if ((lookup_valid && lookup_job == JOB_W'(slot)) ||
                     (pka_valid && pka_job == JOB_W'(slot)) ||
                     (drbg_valid && drbg_job == JOB_W'(slot)) ||
                     (hash_valid && hash_job == JOB_W'(slot))) begin
          armed_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      if (lookup_valid && lookup_job == JOB_W'(slot)) begin
        stamp_q[slot] <= now_q;
        class_q[slot] <= WDOG_SA;
      end else if (hit_valid && hit_job == JOB_W'(slot) && armed_q[slot]) begin
        stamp_q[slot] <= now_q;
        class_q[slot] <= WDOG_ESP;
      end else if (pka_valid && pka_job == JOB_W'(slot)) begin
        stamp_q[slot] <= now_q;
        class_q[slot] <= WDOG_PKA;
      end else if (drbg_valid && drbg_job == JOB_W'(slot)) begin
        stamp_q[slot] <= now_q;
        class_q[slot] <= WDOG_DRBG;
      end else if (hash_valid && hash_job == JOB_W'(slot)) begin
        stamp_q[slot] <= now_q;
        class_q[slot] <= WDOG_HASH;
      end
    end
  end

  // Scan, one slot per cycle. The whole table is visited in NUM_JOBS cycles, well inside
  // one tick, so an age is seen at every value and the modular compare never wraps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
      scan_armed_s1 <= 1'b0;
      scan_release_s1 <= 1'b0;
      scan_expired_s2 <= 1'b0;
    end else begin
      scan_q <= (scan_q == JOB_INDEX_W'(NUM_JOBS - 1)) ? '0 : scan_q + 1'b1;
      scan_armed_s1 <= armed_q[scan_q];
      scan_release_s1 <= held_q[scan_q] && !abandoned_q[scan_q];
      scan_expired_s2 <= scan_armed_s1 && (scan_limit != '0) && (scan_elapsed >= scan_limit);
    end
  end

  always_ff @(posedge clk) begin
    scan_job_s1 <= scan_q;
    scan_stamp_s1 <= stamp_q[scan_q];
    scan_class_s1 <= class_q[scan_q];
    scan_job_s2 <= scan_job_s1;
    scan_class_s2 <= scan_class_s1;
    scan_ring_s2 <= scan_ring_s1;
  end

  assign scan_limit = (32'(scan_class_s1) < NUM_WDOG_CLASS) ? limit[scan_class_s1] : '0;
  assign scan_elapsed = now_q - scan_stamp_s1;

  // Timeout request. While one waits for the arbiter, a newly expired slot is skipped and
  // seen again on the next pass.
  assign request_capture = scan_expired_s2 && !timeout_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_valid <= 1'b0;
    end else if (request_capture) begin
      timeout_valid <= 1'b1;
    end else if (timeout_ready) begin
      timeout_valid <= 1'b0;
    end
  end

  // The request payload stays put until the cycle after the grant, when the done stage
  // reports it
  always_ff @(posedge clk) begin
    if (request_capture) begin
      timeout_job <= JOB_W'(scan_job_s2);
      request_class_q <= scan_class_s2;
      request_ring_q <= scan_ring_s2;
    end
  end

  // Ring of every slot, one copy read by the scan and one for DMA timeouts
  arr_ram_1r1w #(
      .WIDTH(RING_W),
      .DEPTH(NUM_JOBS)
  ) scan_ring_ram (
      .clk         (clk),
      .write_enable(alloc_valid),
      .write_addr  (alloc_job[JOB_INDEX_W-1:0]),
      .write_data  (alloc_ring),
      .read_enable (1'b1),
      .read_addr   (scan_q),
      .read_data   (scan_ring_s1)
  );

  assign ring_read_enable = dma_timeout_valid;
  assign ring_read_addr = dma_timeout_job[JOB_INDEX_W-1:0];

  arr_ram_1r1w #(
      .WIDTH(RING_W),
      .DEPTH(NUM_JOBS)
  ) ring_ram (
      .clk         (clk),
      .write_enable(alloc_valid),
      .write_addr  (alloc_job[JOB_INDEX_W-1:0]),
      .write_data  (alloc_ring),
      .read_enable (ring_read_enable),
      .read_addr   (ring_read_addr),
      .read_data   (ring_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_report_q <= 1'b0;
    end else begin
      dma_report_q <= dma_timeout_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_timeout_valid) begin
      dma_report_job_q <= dma_timeout_job;
    end
  end

  // A DMA timeout of a job the engine watchdog already gave up on changes nothing
  assign dma_timeout_abandoned = abandoned_q[dma_timeout_job[JOB_INDEX_W-1:0]];

  // Reports, the DMA's first when both come in one cycle, sent from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_timeout_valid <= 1'b0;
      report_valid <= 1'b0;
    end else begin
      engine_timeout_valid <= timeout_accept;
      report_valid <= dma_report_q || timeout_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_report_q) begin
      report <= '{
          unit: UNIT_DMA,
          code: ST_TIMEOUT,
          ring: ring_read_data,
          job: dma_report_job_q,
          addr: '0
      };
    end else if (timeout_accept) begin
      report <= '{
          unit: class_unit(request_class_q),
          code: ST_TIMEOUT,
          ring: request_ring_q,
          job: timeout_job,
          addr: '0
      };
    end
  end

  // Slot release. A retired slot whose unit still holds the job is kept, and the scan
  // frees it once the late done has come, in a cycle the retire path leaves free. The host
  // is told of both, so the job stays in its ring's in-flight count until the release.
  assign retire_held = retire_free_valid && abandoned_q[retire_free_job[JOB_INDEX_W-1:0]];
  assign release_valid = scan_release_s1 && !retire_free_valid;
  assign free_valid = (retire_free_valid && !retire_held) || release_valid;
  assign free_job = retire_free_valid ? retire_free_job : JOB_W'(scan_job_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_count <= '0;
    end else begin
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (retire_held && retire_free_job == JOB_W'(slot)) begin
          held_q[slot] <= 1'b1;
        end else if (release_valid && scan_job_s1 == JOB_INDEX_W'(slot)) begin
          held_q[slot] <= 1'b0;
        end
      end
      held_count <= held_count + (JOB_W + 1)'(timeout_accept) - (JOB_W + 1)'(late_done);
    end
  end

  // Hold and release never fall in one cycle, because a release waits for a cycle without
  // a retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= retire_held || release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_held || release_valid) begin
      slot_ring <= retire_held ? retire_free_ring : scan_ring_s1;
      slot_release <= !retire_held;
    end
  end

endmodule
