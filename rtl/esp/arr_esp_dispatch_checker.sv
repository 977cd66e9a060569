// Authentication and commit-order invariants of the inbound commit
module arr_esp_dispatch_checker
  import arr_pkg::*;
  import arr_esp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid_s5,
    // Only the commit fields and the entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input esp_parsed_t             op,
    /* verilator lint_on UNUSEDSIGNAL */
    input status_e                 status,
    input logic             [63:0] top_old,
    input logic             [63:0] top_new,
    input logic                    esp_sa_state_wr_valid,
    input logic                    esp_sa_window_wr_valid,
    input logic                    dispatch_commit_link_valid,
    input esp_commit_link_t        dispatch_commit_link,
    input logic                    commit_dispatch_valid,
    input logic                    dispatch_commit_ready,
    // Only the job and entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input esp_parsed_t             commit_dispatch_job
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A packet that failed its ICV or padding never succeeds
  assert_failed_not_success :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && op.commit && op.commit_status != ST_SUCCESS |-> status != ST_SUCCESS);

  // Only a successful inbound commit writes the window
  assert_window_only_on_success :
  assert property (@(posedge clk) disable iff (!rst_n) esp_sa_window_wr_valid |-> $past(
      valid_s5 && op.commit && op.commit_status == ST_SUCCESS && status == ST_SUCCESS
  ));

  assert_window_with_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_sa_window_wr_valid |-> esp_sa_state_wr_valid);

  assert_top_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && op.commit |-> top_new >= top_old);

  assert_top_still_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && op.commit && status != ST_SUCCESS |-> top_new == top_old);

  // Per SA entry, jobs enter the commit in the order dispatch linked them
  logic [15:0] linked[SA_ENTRIES];
  logic [15:0] committed[SA_ENTRIES];
  logic [15:0] stamp[NUM_JOBS_MAX];
  logic commit_take;

  assign commit_take = commit_dispatch_valid && dispatch_commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < SA_ENTRIES; entry++) begin
        linked[entry] <= '0;
        committed[entry] <= '0;
      end
    end else begin
      if (dispatch_commit_link_valid) begin
        linked[dispatch_commit_link.entry] <= linked[dispatch_commit_link.entry] + 16'd1;
      end
      if (commit_take) begin
        committed[commit_dispatch_job.hit.entry] <= committed[commit_dispatch_job.hit.entry] + 16'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_commit_link_valid) begin
      stamp[dispatch_commit_link.job] <= linked[dispatch_commit_link.entry];
    end
  end

  assert_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_take |-> stamp[commit_dispatch_job.hit.job] == committed[commit_dispatch_job.hit.entry]);

  assert_commit_after_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_take |-> linked[commit_dispatch_job.hit.entry] != committed[commit_dispatch_job.hit.entry]);

endmodule

bind arr_esp_dispatch arr_esp_dispatch_checker checker_inst (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .valid_s5                  (valid_s5),
    .op                        (op),
    .status                    (status),
    .top_old                   (checked_s5.state_old.seq),
    .top_new                   (state_new.seq),
    .esp_sa_state_wr_valid     (esp_sa_state_wr_valid),
    .esp_sa_window_wr_valid    (esp_sa_window_wr_valid),
    .dispatch_commit_link_valid(dispatch_commit_link_valid),
    .dispatch_commit_link      (dispatch_commit_link),
    .commit_dispatch_valid     (commit_dispatch_valid),
    .dispatch_commit_ready     (dispatch_commit_ready),
    .commit_dispatch_job       (commit_dispatch_job)
);
