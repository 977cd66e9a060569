// Slot, queue and hash port rules of the HMAC stage
module arr_esp_hmac_checker
  import arr_pkg::*;
  import arr_hash_pkg::*;
#(
    parameter int unsigned SLOTS        = 16,
    parameter int unsigned SLOT_DEPTH   = 128,
    parameter int unsigned DATA_DEPTH   = 1024,
    parameter int unsigned SLOT_W       = 4,
    parameter int unsigned SLOT_COUNT_W = 8,
    parameter int unsigned DATA_COUNT_W = 11
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic        [        SLOT_W:0]                   slots_used,
    input logic        [       SLOTS-1:0][SLOT_COUNT_W-1:0] slot_count,
    input logic        [DATA_COUNT_W-1:0]                   data_count,
    input logic        [       SLOTS-1:0]                   slot_result,
    input logic        [      SLOT_W-1:0]                   result_slot,
    input logic                                             in_auth_wait,
    input logic                                             sa_esp_auth_valid,
    input logic                                             esp_hash_open_valid,
    input logic                                             hash_esp_open_ready,
    // Only the mode and algorithm are held for the check
    /* verilator lint_off UNUSEDSIGNAL */
    input hash_open_t                                       esp_hash_open,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             lane_hash_chunk_valid,
    input logic                                             hash_lane_chunk_ready,
    input hash_chunk_t                                      lane_hash_chunk,
    input logic                                             hash_esp_result_valid,
    input logic        [       SLOTS-1:0]                   chunk_pending,
    input logic        [       SLOTS-1:0]                   queue_pop,
    input logic                                             chunk_landed_valid,
    input logic        [      SLOT_W-1:0]                   chunk_landed_slot
);

  assert_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= (SLOT_W + 1)'(SLOTS));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    assert_chunk_queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_count[slot] < SLOT_COUNT_W'(SLOT_DEPTH));
  end

  assert_data_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) data_count < DATA_COUNT_W'(DATA_DEPTH));

  // The SA port answers only the read of the packet being set up
  assert_auth_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sa_esp_auth_valid |-> in_auth_wait);

  assert_open_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_hash_open_valid && !hash_esp_open_ready |=>
      esp_hash_open_valid && $stable(
      esp_hash_open.mode
  ) && $stable(
      esp_hash_open.alg
  ));

  assert_chunk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_hash_chunk_valid && !hash_lane_chunk_ready |=>
      lane_hash_chunk_valid && $stable(
      lane_hash_chunk
  ));

  // A result arrives once per slot, and only while the slot is taken
  assert_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_esp_result_valid |-> slots_used != '0 && !slot_result[result_slot]);

  // Each slot has at most one chunk between the pump and the cluster's room bit
  assert_chunk_landed_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_landed_valid |-> chunk_pending[chunk_landed_slot]);

  assert_pump_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & chunk_pending) == '0);

endmodule

bind arr_esp_hmac arr_esp_hmac_checker #(
    .SLOTS       (SLOTS),
    .SLOT_DEPTH  (SLOT_DEPTH),
    .DATA_DEPTH  (DATA_DEPTH),
    .SLOT_W      (SLOT_W),
    .SLOT_COUNT_W(SLOT_COUNT_W),
    .DATA_COUNT_W(DATA_COUNT_W)
) checker_inst (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slots_used           (slots_used),
    .slot_count           (slot_count),
    .data_count           (data_count),
    .slot_result          (slot_result),
    .result_slot          (context_slot[hash_esp_result.context_id]),
    .in_auth_wait         (intake_state == INTAKE_AUTH),
    .sa_esp_auth_valid    (sa_esp_auth_valid),
    .esp_hash_open_valid  (esp_hash_open_valid),
    .hash_esp_open_ready  (hash_esp_open_ready),
    .esp_hash_open        (esp_hash_open),
    .lane_hash_chunk_valid(lane_hash_chunk_valid),
    .hash_lane_chunk_ready(hash_lane_chunk_ready),
    .lane_hash_chunk      (lane_hash_chunk),
    .hash_esp_result_valid(hash_esp_result_valid),
    .chunk_pending        (chunk_pending),
    .queue_pop            (queue_pop),
    .chunk_landed_valid   (chunk_landed_valid),
    .chunk_landed_slot    (chunk_landed_slot)
);
