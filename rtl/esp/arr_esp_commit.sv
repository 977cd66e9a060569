// Per-SA commit order for inbound results. Dispatch links every inbound job behind the previous
// uncommitted inbound job of its SA entry, and results from the lanes and from the dispatch
// pre-check arrive in any order and wait in a RAM indexed by job. A job is ready once its result
// is in and its predecessor has left for the commit, so jobs of one SA leave in dispatch order
// and a job never waits on another SA or on a later job.
module arr_esp_commit
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter int unsigned NUM_JOBS  = NUM_JOBS_MAX,
    parameter int unsigned OUT_DEPTH = 4
) (
    input  logic             clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             dispatch_commit_link_valid,
    input  esp_commit_link_t dispatch_commit_link,
    input  logic             result_commit_valid,
    input  esp_lane_done_t   result_commit_job,
    output logic             commit_dispatch_valid,
    input  logic             dispatch_commit_ready,
    output esp_lane_done_t   commit_dispatch_job
);

  localparam int unsigned ID_W = $clog2(NUM_JOBS);
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);

  // Per job: linked and not yet issued, result in, predecessor not yet issued, successor
  logic [NUM_JOBS-1:0] pending;
  logic [NUM_JOBS-1:0] done;
  logic [NUM_JOBS-1:0] waiting;
  logic [NUM_JOBS-1:0] next_valid;
  logic [NUM_JOBS-1:0][ID_W-1:0] next_job;

  // Per job: its SA entry, which tells a live tail from a stale one
  logic [NUM_JOBS-1:0][SA_ENTRY_W-1:0] job_entry;

  // Link, one cycle after dispatch while the tail table is read
  logic link_valid;
  logic [ID_W-1:0] link_job;
  logic [SA_ENTRY_W-1:0] link_entry;
  logic [ID_W-1:0] link_tail;
  logic [ID_W-1:0] tail_read_data;
  logic link_behind;
  logic bypass_valid;
  logic [ID_W-1:0] bypass_job;

  // Issue
  logic [NUM_JOBS-1:0] ready;
  // The one-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_JOBS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ID_W-1:0] pick_job;
  logic pick_any;
  logic pick;
  logic [ID_W-1:0] release_job;
  logic release_valid;
  logic read_valid;
  esp_lane_done_t read_data;
  logic [COUNT_W-1:0] out_count;

  // Result index
  logic [ID_W-1:0] result_job;

  assign result_job = ID_W'(result_commit_job.hit.job);

  // Tail table, the last linked job of every SA entry. Its words are never cleared: a tail
  // counts only while its job is pending for the same entry, since a job that left may
  // already be linked again for another SA.
  arr_ram_1r1w #(
      .WIDTH(ID_W),
      .DEPTH(SA_ENTRIES)
  ) tail_ram (
      .clk         (clk),
      .write_enable(link_valid),
      .write_addr  (link_entry),
      .write_data  (link_job),
      .read_enable (dispatch_commit_link_valid),
      .read_addr   (dispatch_commit_link.entry),
      .read_data   (tail_read_data)
  );

  // A read in the cycle that writes the same entry returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid   <= 1'b0;
      bypass_valid <= 1'b0;
    end else begin
      link_valid   <= dispatch_commit_link_valid;
      bypass_valid <= link_valid && link_entry == dispatch_commit_link.entry;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_commit_link_valid) begin
      link_job   <= ID_W'(dispatch_commit_link.job);
      link_entry <= dispatch_commit_link.entry;
      bypass_job <= link_job;
    end
  end

  assign link_tail = bypass_valid ? bypass_job : tail_read_data;

  // A predecessor issued in this cycle has already released its successor slot, so the new job
  // must not wait on it
  assign link_behind = pending[link_tail] && job_entry[link_tail] == link_entry &&
                       !(pick && pick_job == link_tail);

  assign ready = done & ~waiting;
  assign pick = pick_any && (32'(out_count) + 32'(read_valid) < OUT_DEPTH);
  assign release_valid = pick && next_valid[pick_job];
  assign release_job = next_job[pick_job];

  arr_rr_arb #(
      .N(NUM_JOBS)
  ) pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready),
      .advance    (pick),
      .grant      (pick_grant),
      .grant_index(pick_job),
      .grant_valid(pick_any)
  );

  // Job table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      done <= '0;
      waiting <= '0;
      next_valid <= '0;
    end else begin
      if (pick) begin
        pending[pick_job] <= 1'b0;
        done[pick_job] <= 1'b0;
        next_valid[pick_job] <= 1'b0;
      end
      if (release_valid) begin
        waiting[release_job] <= 1'b0;
      end
      if (result_commit_valid) begin
        done[result_job] <= 1'b1;
      end
      if (link_valid) begin
        pending[link_job] <= 1'b1;
        waiting[link_job] <= link_behind;
        next_valid[link_job] <= 1'b0;
        if (link_behind) begin
          next_valid[link_tail] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid && link_behind) begin
      next_job[link_tail] <= link_job;
    end
    if (link_valid) begin
      job_entry[link_job] <= link_entry;
    end
  end

  // Results wait here until their turn
  arr_ram_1r1w #(
      .WIDTH($bits(esp_lane_done_t)),
      .DEPTH(NUM_JOBS)
  ) result_ram (
      .clk         (clk),
      .write_enable(result_commit_valid),
      .write_addr  (result_job),
      .write_data  (result_commit_job),
      .read_enable (pick),
      .read_addr   (pick_job),
      .read_data   (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= pick;
    end
  end

  // Issue order is commit order. Pick reserved a place, so the ready output is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_fifo #(
      .T    (esp_lane_done_t),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (out_in_ready),
      .in_data  (read_data),
      .out_valid(commit_dispatch_valid),
      .out_ready(dispatch_commit_ready),
      .out_data (commit_dispatch_job),
      .count    (out_count)
  );

endmodule
