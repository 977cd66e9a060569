// Hash cluster handshakes, context ownership and block accounting
module arr_hash_checker
  import arr_hash_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         esp_hash_open_valid,
    input logic                         hash_esp_open_ready,
    input logic         [CONTEXT_W-1:0] hash_esp_open_context,
    input hash_open_t                   esp_hash_open,
    input logic                         lane_hash_chunk_valid,
    input logic                         hash_lane_chunk_ready,
    input hash_chunk_t                  lane_hash_chunk,
    input logic                         hash_esp_result_valid,
    input logic                         esp_hash_result_ready,
    input hash_result_t                 hash_esp_result,
    input logic         [NUM_CORES-1:0] hash_core_busy,
    input hash_job_t                    core_dispatch_current            [NUM_CORES],
    input logic         [NUM_CORES-1:0] dispatch_core_grant,
    input hash_job_t                    dispatch_core_job,
    input logic                         dispatch_contexts_release_valid,
    input logic         [CONTEXT_W-1:0] dispatch_contexts_release_context
);

  // Reset
  // Power-up values can still show in the first sampled cycle of reset, so the check starts with the second
  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !hash_esp_open_ready && !hash_lane_chunk_ready && !hash_esp_result_valid);

  logic unused_fields;
  assign unused_fields = ^{esp_hash_open.inner_state, esp_hash_open.outer_state,
                           dispatch_core_job.alg, dispatch_core_job.mode, dispatch_core_job.role};

  // Handshakes
  logic chunk_stalled;
  logic result_stalled;
  logic open_fire;
  logic chunk_fire;
  logic result_fire;

  assign chunk_stalled = lane_hash_chunk_valid && !hash_lane_chunk_ready;
  assign result_stalled = hash_esp_result_valid && !esp_hash_result_ready;
  assign open_fire = esp_hash_open_valid && hash_esp_open_ready;
  assign chunk_fire = lane_hash_chunk_valid && hash_lane_chunk_ready;
  assign result_fire = hash_esp_result_valid && esp_hash_result_ready;

  assert_chunk_held :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_stalled |=> lane_hash_chunk_valid);

  assert_chunk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_stalled |=> $stable(lane_hash_chunk));

  assert_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) result_stalled |=> hash_esp_result_valid);

  assert_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) result_stalled |=> $stable(hash_esp_result));

  // A context is on at most one core
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_owner
    for (genvar m = k + 1; m < NUM_CORES; m++) begin : gen_pair
      assert_one_core_per_context :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(hash_core_busy[k] && hash_core_busy[m] &&
            (core_dispatch_current[k].context_id == core_dispatch_current[m].context_id)));
    end
  end

  // Shadow model of the contexts, kept from the ports and the grants
  logic [NUM_CONTEXTS-1:0] model_open;
  logic [NUM_CONTEXTS-1:0] model_closed;
  logic [NUM_CONTEXTS-1:0] model_owned;
  logic [NUM_CONTEXTS-1:0] model_aborted;
  hash_alg_e model_alg[NUM_CONTEXTS];
  hash_mode_e model_mode[NUM_CONTEXTS];
  logic [LENGTH_W-1:0] model_length[NUM_CONTEXTS];
  logic [15:0] model_granted[NUM_CONTEXTS];
  logic [15:0] model_finished[NUM_CONTEXTS];
  logic [NUM_CORES-1:0] busy_before;
  logic table_grant;

  assign table_grant = (dispatch_core_grant != '0) && (dispatch_core_job.source == SOURCE_TABLE);

  function automatic logic [15:0] expected_blocks(input hash_alg_e alg, input hash_mode_e mode,
                                                  input logic [LENGTH_W-1:0] length);
    logic [LENGTH_W:0] padded;
    padded = {1'b0, length} + (wide(alg) ? (LENGTH_W + 1)'(16) : (LENGTH_W + 1)'(8));
    return 16'(wide(alg) ? padded >> 7 : padded >> 6) + ((mode == HASH_PLAIN) ? 16'd1 : 16'd2);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open   <= '0;
      model_closed <= '0;
      model_owned  <= '0;
      model_aborted <= '0;
      busy_before  <= '0;
      for (int i = 0; i < NUM_CONTEXTS; i++) begin
        model_length[i] <= '0;
        model_granted[i] <= '0;
        model_finished[i] <= '0;
        model_alg[i] <= HASH_SHA1;
        model_mode[i] <= HASH_PLAIN;
      end
    end else begin
      busy_before <= hash_core_busy;
      if (open_fire) begin
        model_open[hash_esp_open_context] <= 1'b1;
        model_closed[hash_esp_open_context] <= 1'b0;
        model_owned[hash_esp_open_context] <= 1'b0;
        model_aborted[hash_esp_open_context] <= 1'b0;
        model_alg[hash_esp_open_context] <= esp_hash_open.alg;
        model_mode[hash_esp_open_context] <= esp_hash_open.mode;
        model_length[hash_esp_open_context] <= '0;
        model_granted[hash_esp_open_context] <= '0;
        model_finished[hash_esp_open_context] <= '0;
      end
      if (chunk_fire && (lane_hash_chunk.kind == CHUNK_DATA)) begin
        model_length[lane_hash_chunk.context_id] <=
            model_length[lane_hash_chunk.context_id] + LENGTH_W'(lane_hash_chunk.bytes);
        if (lane_hash_chunk.last) begin
          model_closed[lane_hash_chunk.context_id] <= 1'b1;
        end
      end
      if (chunk_fire && (lane_hash_chunk.kind == CHUNK_ABORT)) begin
        model_aborted[lane_hash_chunk.context_id] <= 1'b1;
      end
      if (dispatch_core_grant != '0) begin
        model_granted[dispatch_core_job.context_id] <=
            model_granted[dispatch_core_job.context_id] + 16'd1;
      end
      if (table_grant) begin
        model_owned[dispatch_core_job.context_id] <= 1'b1;
      end
      if (dispatch_contexts_release_valid) begin
        model_owned[dispatch_contexts_release_context] <= 1'b0;
      end
      for (int k = 0; k < NUM_CORES; k++) begin
        if (busy_before[k] && !hash_core_busy[k]) begin
          model_finished[core_dispatch_current[k].context_id] <=
              model_finished[core_dispatch_current[k].context_id] + 16'd1;
        end
      end
      if (result_fire) begin
        model_open[hash_esp_result.context_id] <= 1'b0;
      end
    end
  end

  // Ports against the model. An aborted context is free again once no core holds it.
  assert_open_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_fire |-> !model_open[hash_esp_open_context] ||
                    (model_aborted[hash_esp_open_context] &&
                     !model_owned[hash_esp_open_context]));

  assert_chunk_open_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> model_open[lane_hash_chunk.context_id] &&
                     !model_closed[lane_hash_chunk.context_id] &&
                     !model_aborted[lane_hash_chunk.context_id]);

  assert_chunk_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> lane_hash_chunk.kind inside {CHUNK_DATA, CHUNK_ICV, CHUNK_ABORT});

  assert_no_result_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_esp_result_valid |-> !model_aborted[hash_esp_result.context_id]);

  assert_result_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_esp_result_valid |-> model_open[hash_esp_result.context_id] &&
                                model_closed[hash_esp_result.context_id]);

  // A table grant takes a context that is on no core and not waiting for its write-back
  assert_table_grant_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_grant |-> !model_owned[dispatch_core_job.context_id]);

  assert_grant_open_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dispatch_core_grant != '0) |-> model_open[dispatch_core_job.context_id]);

  // No block lost or run twice: at the result every granted block has run once, and the count
  // is what the padded length and the outer block give
  assert_blocks_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_esp_result_valid |->
      model_finished[hash_esp_result.context_id] == model_granted[hash_esp_result.context_id]);

  assert_block_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_esp_result_valid |->
      model_granted[hash_esp_result.context_id] ==
      expected_blocks(
      model_alg[hash_esp_result.context_id],
      model_mode[hash_esp_result.context_id],
      model_length[hash_esp_result.context_id]
  ));

  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : gen_context
    assert_finished_bound :
    assert property (@(posedge clk) disable iff (!rst_n) model_finished[i] <= model_granted[i]);
  end

  assert_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dispatch_core_grant));

endmodule

bind arr_hash arr_hash_checker checker_inst (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .esp_hash_open_valid              (esp_hash_open_valid),
    .hash_esp_open_ready              (hash_esp_open_ready),
    .hash_esp_open_context            (hash_esp_open_context),
    .esp_hash_open                    (esp_hash_open),
    .lane_hash_chunk_valid            (lane_hash_chunk_valid),
    .hash_lane_chunk_ready            (hash_lane_chunk_ready),
    .lane_hash_chunk                  (lane_hash_chunk),
    .hash_esp_result_valid            (hash_esp_result_valid),
    .esp_hash_result_ready            (esp_hash_result_ready),
    .hash_esp_result                  (hash_esp_result),
    .hash_core_busy                   (hash_core_busy),
    .core_dispatch_current            (core_dispatch_current),
    .dispatch_core_grant              (dispatch_core_grant),
    .dispatch_core_job                (dispatch_core_job),
    .dispatch_contexts_release_valid  (dispatch_contexts_release_valid),
    .dispatch_contexts_release_context(dispatch_contexts_release_context)
);
