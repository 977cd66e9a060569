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

  // Per SA entry: last linked job
  logic [SA_ENTRIES-1:0] tail_valid;
  logic [SA_ENTRIES-1:0][ID_W-1:0] tail_job;

  // Link
  logic [ID_W-1:0] link_job;
  logic [SA_ENTRY_W-1:0] link_entry;
  logic [ID_W-1:0] link_tail;
  logic link_behind;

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
  logic [ID_W-1:0] read_job;
  esp_lane_done_t read_data;
  logic [COUNT_W-1:0] out_count;

  // Result index
  logic [ID_W-1:0] result_job;

  assign link_job = ID_W'(dispatch_commit_link.job);
  assign link_entry = dispatch_commit_link.entry;
  assign link_tail = tail_job[link_entry];
  assign result_job = ID_W'(result_commit_job.hit.job);

  // A predecessor issued in this cycle has already released its successor slot, so the new job
  // must not wait on it
  assign link_behind = tail_valid[link_entry] && pending[link_tail] &&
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
      if (dispatch_commit_link_valid) begin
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
    if (dispatch_commit_link_valid && link_behind) begin
      next_job[link_tail] <= link_job;
    end
  end

  // Tail table. The tail is dropped once its job has left and no later job took its place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid <= '0;
    end else begin
      if (read_valid && tail_job[read_data.hit.entry] == read_job) begin
        tail_valid[read_data.hit.entry] <= 1'b0;
      end
      if (dispatch_commit_link_valid) begin
        tail_valid[link_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_commit_link_valid) begin
      tail_job[link_entry] <= link_job;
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

  always_ff @(posedge clk) begin
    if (pick) begin
      read_job <= pick_job;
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
