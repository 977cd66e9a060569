// Hash cluster handshakes, context ownership and block accounting, on the merged requester side
module arr_hash_checker
  import arr_hash_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         open_valid,
    input logic                         open_ready,
    input logic         [CONTEXT_W-1:0] open_context,
    input hash_open_t                   open_request,
    input logic                         chunk_valid,
    input logic                         chunk_ready,
    input hash_chunk_t                  chunk,
    input logic                         result_valid,
    input logic                         result_ready,
    input hash_result_t                 result_data,
    input logic         [NUM_CORES-1:0] hash_core_busy,
    input logic                         esp_hash_open_valid,
    input logic                         hash_esp_open_ready,
    input logic                         sa_hash_open_valid,
    input logic                         hash_sa_open_ready,
    input hash_alg_e                    sa_hash_open_alg,
    input logic                         lane_hash_chunk_valid,
    input logic                         hash_lane_chunk_ready,
    input hash_chunk_t                  lane_hash_chunk,
    input logic                         sa_hash_chunk_valid,
    input logic                         hash_sa_chunk_ready,
    input hash_chunk_t                  sa_hash_chunk,
    input logic                         hash_esp_result_valid,
    input logic                         hash_sa_result_valid,
    input logic                         sa_hash_result_ready,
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
      !open_ready && !chunk_ready && !result_valid);

  logic unused_fields;
  assign unused_fields = ^{open_request.inner_state, open_request.outer_state,
                           dispatch_core_job.alg, dispatch_core_job.mode, dispatch_core_job.role,
                           chunk.last, chunk.bytes, chunk.icv_half, chunk.data};

  // Handshakes
  logic chunk_stalled;
  logic result_stalled;
  logic open_fire;
  logic chunk_fire;
  logic result_fire;

  assign chunk_stalled = lane_hash_chunk_valid && !hash_lane_chunk_ready;
  assign result_stalled = result_valid && !result_ready;
  assign open_fire = open_valid && open_ready;
  assign chunk_fire = chunk_valid && chunk_ready;
  assign result_fire = result_valid && result_ready;

  // The merged chunk stream may change requester while stalled, so the lane port is checked
  assert_chunk_held :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_stalled |=> lane_hash_chunk_valid);

  assert_chunk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_stalled |=> $stable(lane_hash_chunk));

  assert_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) result_stalled |=> result_valid);

  assert_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) result_stalled |=> $stable(result_data));

  // Requester ports
  logic [NUM_CONTEXTS-1:0] opened_by_sa;
  logic sa_open_stalled;
  logic sa_chunk_stalled;
  logic sa_result_stalled;

  assign sa_open_stalled   = sa_hash_open_valid && !hash_sa_open_ready;
  assign sa_chunk_stalled  = sa_hash_chunk_valid && !hash_sa_chunk_ready;
  assign sa_result_stalled = hash_sa_result_valid && !sa_hash_result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_by_sa <= '0;
    end else if (open_fire) begin
      opened_by_sa[open_context] <= sa_hash_open_valid && hash_sa_open_ready;
    end
  end

  assert_one_opener :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(esp_hash_open_valid && hash_esp_open_ready && sa_hash_open_valid && hash_sa_open_ready));

  assert_one_chunk_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hash_lane_chunk_ready && hash_sa_chunk_ready));

  assert_sa_open_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_open_stalled |=> sa_hash_open_valid && $stable(
      sa_hash_open_alg
  ));

  assert_sa_chunk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_chunk_stalled |=> sa_hash_chunk_valid && $stable(
      sa_hash_chunk
  ));

  assert_sa_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_result_stalled |=> hash_sa_result_valid && $stable(
      result_data
  ));

  // Chunks come from the requester that opened the context, and results go back to it
  assert_lane_chunk_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_hash_chunk_valid && hash_lane_chunk_ready |-> !opened_by_sa[lane_hash_chunk.context_id]);

  assert_sa_chunk_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_hash_chunk_valid && hash_sa_chunk_ready |-> opened_by_sa[sa_hash_chunk.context_id]);

  assert_result_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (hash_sa_result_valid == opened_by_sa[result_data.context_id]) &&
                       (hash_esp_result_valid == !opened_by_sa[result_data.context_id]));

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
    if (mode == HASH_STATE) begin
      return 16'(wide(alg) ? length >> 7 : length >> 6);
    end
    return 16'(wide(alg) ? padded >> 7 : padded >> 6) + ((mode == HASH_PLAIN) ? 16'd1 : 16'd2);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open <= '0;
      model_closed <= '0;
      model_owned <= '0;
      model_aborted <= '0;
      busy_before <= '0;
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
        model_open[open_context] <= 1'b1;
        model_closed[open_context] <= 1'b0;
        model_owned[open_context] <= 1'b0;
        model_aborted[open_context] <= 1'b0;
        model_alg[open_context] <= open_request.alg;
        model_mode[open_context] <= open_request.mode;
        model_length[open_context] <= '0;
        model_granted[open_context] <= '0;
        model_finished[open_context] <= '0;
      end
      if (chunk_fire && (chunk.kind == CHUNK_DATA)) begin
        model_length[chunk.context_id] <= model_length[chunk.context_id] + LENGTH_W'(chunk.bytes);
        if (chunk.last) begin
          model_closed[chunk.context_id] <= 1'b1;
        end
      end
      if (chunk_fire && (chunk.kind == CHUNK_ABORT)) begin
        model_aborted[chunk.context_id] <= 1'b1;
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
        model_open[result_data.context_id] <= 1'b0;
      end
    end
  end

  // Ports against the model. An aborted context is free again once no core holds it.
  assert_open_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_fire |-> !model_open[open_context] ||
                    (model_aborted[open_context] &&
                     !model_owned[open_context]));

  assert_chunk_open_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> model_open[chunk.context_id] &&
                     !model_closed[chunk.context_id] &&
                     !model_aborted[chunk.context_id]);

  assert_chunk_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> chunk.kind inside {CHUNK_DATA, CHUNK_ICV, CHUNK_ABORT});

  assert_no_result_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> !model_aborted[result_data.context_id]);

  assert_result_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> model_open[result_data.context_id] &&
                                model_closed[result_data.context_id]);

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
      result_valid |->
      model_finished[result_data.context_id] == model_granted[result_data.context_id]);

  assert_block_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |->
      model_granted[result_data.context_id] ==
      expected_blocks(
      model_alg[result_data.context_id],
      model_mode[result_data.context_id],
      model_length[result_data.context_id]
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
    .open_valid                       (open_valid),
    .open_ready                       (open_ready),
    .open_context                     (open_context),
    .open_request                     (open_request),
    .chunk_valid                      (chunk_valid),
    .chunk_ready                      (chunk_ready),
    .chunk                            (chunk),
    .result_valid                     (result_valid),
    .result_ready                     (result_ready),
    .result_data                      (result_data),
    .hash_core_busy                   (hash_core_busy),
    .esp_hash_open_valid              (esp_hash_open_valid),
    .hash_esp_open_ready              (hash_esp_open_ready),
    .sa_hash_open_valid               (sa_hash_open_valid),
    .hash_sa_open_ready               (hash_sa_open_ready),
    .sa_hash_open_alg                 (sa_hash_open_alg),
    .lane_hash_chunk_valid            (lane_hash_chunk_valid),
    .hash_lane_chunk_ready            (hash_lane_chunk_ready),
    .lane_hash_chunk                  (lane_hash_chunk),
    .sa_hash_chunk_valid              (sa_hash_chunk_valid),
    .hash_sa_chunk_ready              (hash_sa_chunk_ready),
    .sa_hash_chunk                    (sa_hash_chunk),
    .hash_esp_result_valid            (hash_esp_result_valid),
    .hash_sa_result_valid             (hash_sa_result_valid),
    .sa_hash_result_ready             (sa_hash_result_ready),
    .core_dispatch_current            (core_dispatch_current),
    .dispatch_core_grant              (dispatch_core_grant),
    .dispatch_core_job                (dispatch_core_job),
    .dispatch_contexts_release_valid  (dispatch_contexts_release_valid),
    .dispatch_contexts_release_context(dispatch_contexts_release_context)
);
