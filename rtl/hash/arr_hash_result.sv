// Result queue, ICV truncation and constant-time compare of the hash cluster. Every result takes
// the same three cycles from the queue to the output register, and the compare ORs the
// difference of every ICV byte, so a match and a mismatch are indistinguishable in time. A
// context that never received its expected ICV reports a mismatch.
module arr_hash_result
  import arr_hash_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            dispatch_result_valid,
    input  hash_out_t                       dispatch_result,
    output logic                            result_dispatch_pop,
    input  logic                            contexts_result_icv_valid,
    input  logic         [     CONTEXT_W:0] contexts_result_icv_addr,
    input  logic         [           127:0] contexts_result_icv_data,
    input  logic         [NUM_CONTEXTS-1:0] contexts_result_icv_complete,
    input  logic         [NUM_CONTEXTS-1:0] contexts_result_for_sa,
    output logic                            hash_esp_result_valid,
    input  logic                            esp_hash_result_ready,
    output hash_result_t                    hash_esp_result,
    output logic                            result_for_sa,
    output logic                            result_contexts_retire_valid,
    output logic         [   CONTEXT_W-1:0] result_contexts_retire_context
);

  // Queue
  logic queue_ready;
  logic queue_valid;
  hash_out_t queue_head;
  logic [$clog2(RESULT_DEPTH+1)-1:0] queue_count;

  arr_fifo #(
      .T    (hash_out_t),
      .DEPTH(RESULT_DEPTH)
  ) queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dispatch_result_valid),
      .in_ready (queue_ready),
      .in_data  (dispatch_result),
      .out_valid(queue_valid),
      .out_ready(result_dispatch_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  // Expected ICVs, two 16-byte halves per context
  logic icv_read;
  logic [CONTEXT_W:0] icv_read_addr;
  logic [127:0] icv_read_data;

  arr_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(2 * NUM_CONTEXTS)
  ) icv_table (
      .clk         (clk),
      .write_enable(contexts_result_icv_valid),
      .write_addr  (contexts_result_icv_addr),
      .write_data  (contexts_result_icv_data),
      .read_enable (icv_read),
      .read_addr   (icv_read_addr),
      .read_data   (icv_read_data)
  );

  // Compare pipeline: read the first half, read the second half, compare
  logic first_valid;
  logic second_valid;
  hash_out_t first_entry;
  hash_out_t second_entry;
  logic [127:0] icv_first_half;
  logic output_free;

  assign output_free = !hash_esp_result_valid || esp_hash_result_ready;
  assign result_dispatch_pop = queue_valid && !first_valid && !second_valid && output_free;
  assign icv_read = result_dispatch_pop || first_valid;
  assign icv_read_addr = first_valid ? {first_entry.context_id, 1'b1} :
                                       {queue_head.context_id, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      second_valid <= 1'b0;
      hash_esp_result_valid <= 1'b0;
    end else begin
      first_valid  <= result_dispatch_pop;
      second_valid <= first_valid;
      if (second_valid) begin
        hash_esp_result_valid <= 1'b1;
      end else if (esp_hash_result_ready) begin
        hash_esp_result_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_dispatch_pop) begin
      first_entry <= queue_head;
    end
    if (first_valid) begin
      second_entry   <= first_entry;
      icv_first_half <= icv_read_data;
    end
  end

  // Truncate and compare
  logic [STATE_W-1:0] digest;
  logic [STATE_W-1:0] keep_mask;
  logic [STATE_W-1:0] expected;
  logic [6:0] keep_bytes;
  logic difference;

  always_comb begin
    digest = state_of_words(second_entry.alg, second_entry.words);
    unique case (second_entry.mode)
      HASH_PLAIN: keep_bytes = digest_bytes(second_entry.alg);
      HASH_STATE: keep_bytes = state_bytes(second_entry.alg);
      default:    keep_bytes = icv_bytes(second_entry.alg);
    endcase
    for (int i = 0; i < STATE_W / 8; i++) begin
      keep_mask[STATE_W-1-8*i-:8] = (7'(i) < keep_bytes) ? 8'hff : 8'h00;
    end
    expected   = {icv_first_half, icv_read_data, 256'h0};
    difference = |((digest ^ expected) & keep_mask);
  end

  always_ff @(posedge clk) begin
    if (second_valid) begin
      hash_esp_result.context_id <= second_entry.context_id;
      result_for_sa <= contexts_result_for_sa[second_entry.context_id];
      hash_esp_result.digest <= digest & keep_mask;
      hash_esp_result.icv_match <= (second_entry.mode == HASH_HMAC_IN) && !difference &&
          contexts_result_icv_complete[second_entry.context_id];
    end
  end

  assign result_contexts_retire_valid   = hash_esp_result_valid && esp_hash_result_ready;
  assign result_contexts_retire_context = hash_esp_result.context_id;

  logic unused_result;
  assign unused_result = ^{queue_count, second_entry.result};


endmodule
