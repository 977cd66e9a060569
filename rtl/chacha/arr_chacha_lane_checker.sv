// ChaCha20-Poly1305 lane packet order and buffer bounds
module arr_chacha_lane_checker #(
    parameter int unsigned BEAT_COUNT_W = 7,
    parameter int unsigned CONTEXT_COUNT_W = 4,
    parameter int unsigned KEYSTREAM_COUNT_W = 5,
    parameter int unsigned TAG_COUNT_W = 4,
    parameter int unsigned OUT_COUNT_W = 7
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             esp_lane_valid,
    input logic                                                             lane_esp_ready,
    input logic                                                             lane_esp_valid,
    input logic                                                             esp_lane_ready,
    // Only the framing fields of a block are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_chacha_pkg::chacha_lane_in_t                                  esp_lane_block,
    input arr_chacha_pkg::chacha_lane_out_t                                 lane_esp_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             [             BEAT_COUNT_W-1:0] beat_count,
    input logic                             [          CONTEXT_COUNT_W-1:0] context_count,
    input logic                             [        KEYSTREAM_COUNT_W-1:0] keystream_reserved,
    input logic                             [        KEYSTREAM_COUNT_W-1:0] keystream_ram_count,
    input logic                             [              TAG_COUNT_W-1:0] tags_open,
    input logic                             [              OUT_COUNT_W-1:0] out_count,
    input logic                                                             ring_out_valid,
    input logic                                                             out_push,
    input logic                                                             beat_pop,
    input arr_pkg::lane_op_e                                                beat_op,
    input logic                             [arr_chacha_pkg::CONTEXT_W-1:0] beat_key_index,
    input logic                             [arr_chacha_pkg::CONTEXT_W-1:0] release_ptr,
    input logic                                                             keystream_pop,
    input logic                                                             keystream_valid,
    input logic                                                             poly_out_valid,
    input logic                                                             icv_valid
);

  import arr_pkg::*;
  import arr_chacha_pkg::*;

  logic input_taken;
  logic output_taken;

  assign input_taken  = esp_lane_valid && lane_esp_ready;
  assign output_taken = lane_esp_valid && esp_lane_ready;

  // Input packet order: setup, AAD, data, length
  typedef enum logic [1:0] {
    EXPECT_SETUP,
    EXPECT_AAD,
    EXPECT_TEXT,
    EXPECT_LENGTH
  } expect_e;

  expect_e input_expect;
  logic [LANE_PACKET_W-1:0] input_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_expect <= EXPECT_SETUP;
      input_packet <= '0;
    end else if (input_taken) begin
      unique case (esp_lane_block.op)
        LANE_OP_J0: begin
          input_expect <= EXPECT_AAD;
          input_packet <= esp_lane_block.packet;
        end
        LANE_OP_AAD: input_expect <= EXPECT_TEXT;
        LANE_OP_DATA: input_expect <= esp_lane_block.last ? EXPECT_LENGTH : EXPECT_TEXT;
        default: input_expect <= EXPECT_SETUP;
      endcase
    end
  end

  assert_input_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) input_taken |->
      (esp_lane_block.op == LANE_OP_J0 && input_expect == EXPECT_SETUP && esp_lane_block.first) ||
      (esp_lane_block.op == LANE_OP_AAD && input_expect == EXPECT_AAD &&
       (esp_lane_block.bytes == 5'd8 || esp_lane_block.bytes == 5'd12)) ||
      (esp_lane_block.op == LANE_OP_DATA && input_expect == EXPECT_TEXT &&
       esp_lane_block.bytes != 5'd0 && esp_lane_block.bytes <= 5'd16 &&
       (esp_lane_block.last || esp_lane_block.bytes == 5'd16)) ||
      (esp_lane_block.op == LANE_OP_LEN && esp_lane_block.last &&
       (input_expect == EXPECT_TEXT || input_expect == EXPECT_LENGTH)));

  assert_input_packet_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_taken && esp_lane_block.op != LANE_OP_J0 |-> esp_lane_block.packet == input_packet);

  // Output order: the data beats of a packet, then its tag beat
  logic output_open;
  logic output_data_done;
  logic [LANE_PACKET_W-1:0] output_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_open <= 1'b0;
      output_data_done <= 1'b0;
      output_packet <= '0;
    end else if (output_taken) begin
      output_open <= !lane_esp_block.tag_beat;
      output_data_done <= !lane_esp_block.tag_beat && lane_esp_block.last;
      output_packet <= lane_esp_block.packet;
    end
  end

  assert_output_data_then_tag :
  assert property (@(posedge clk) disable iff (!rst_n) output_taken && output_data_done |->
      lane_esp_block.tag_beat);

  assert_output_packet_steady :
  assert property (@(posedge clk) disable iff (!rst_n) output_taken && output_open |->
      lane_esp_block.packet == output_packet);

  assert_tag_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n) lane_esp_valid && lane_esp_block.tag_beat |->
      lane_esp_block.last && lane_esp_block.bytes == 5'd16);

  assert_data_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_esp_valid && !lane_esp_block.tag_beat |->
      !lane_esp_block.icv_match && lane_esp_block.bytes != 5'd0 &&
      lane_esp_block.bytes <= 5'd16);

  // Tags leave in the order the packets came in
  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  logic [LANE_PACKET_W-1:0] order_packet[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_write_ptr;
  logic [ORDER_W-1:0] order_read_ptr;
  logic [ORDER_W:0] order_count;
  logic order_push;
  logic order_pop;

  assign order_push = input_taken && (esp_lane_block.op == LANE_OP_J0);
  assign order_pop  = output_taken && lane_esp_block.tag_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_ptr <= '0;
      order_read_ptr <= '0;
      order_count <= '0;
    end else begin
      if (order_push) begin
        order_write_ptr <= order_write_ptr + 1'b1;
      end
      if (order_pop) begin
        order_read_ptr <= order_read_ptr + 1'b1;
      end
      if (order_push != order_pop) begin
        order_count <= order_push ? order_count + 1'b1 : order_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_packet[order_write_ptr] <= esp_lane_block.packet;
    end
  end

  assert_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> order_count < (ORDER_W + 1)'(ORDER_DEPTH));

  assert_tag_for_open_packet :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_count != '0);

  assert_tag_in_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_pop |-> lane_esp_block.packet == order_packet[order_read_ptr]);

  // Buffers and credits
  assert_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= BEAT_COUNT_W'(BEAT_DEPTH));

  assert_context_bound :
  assert property (@(posedge clk) disable iff (!rst_n) context_count <= CONTEXT_COUNT_W'(CONTEXTS));

  assert_keystream_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      keystream_reserved <= KEYSTREAM_COUNT_W'(KEYSTREAM_DEPTH));

  assert_keystream_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_valid |-> keystream_ram_count < KEYSTREAM_COUNT_W'(KEYSTREAM_DEPTH));

  assert_keystream_present :
  assert property (@(posedge clk) disable iff (!rst_n) keystream_pop |-> keystream_valid);

  assert_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push |-> out_count < OUT_COUNT_W'(OUT_DEPTH));

  assert_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tags_open <= TAG_COUNT_W'(TAG_DEPTH));

  // Contexts leave in the order they were given out
  assert_context_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_pop && beat_op == LANE_OP_LEN |-> beat_key_index == release_ptr);

  assert_tag_meets_icv :
  assert property (@(posedge clk) disable iff (!rst_n) poly_out_valid |-> icv_valid);

endmodule

bind arr_chacha_lane arr_chacha_lane_checker #(
    .BEAT_COUNT_W     (BEAT_FIFO_COUNT_W),
    .CONTEXT_COUNT_W  (CONTEXT_COUNT_W),
    .KEYSTREAM_COUNT_W(KEYSTREAM_COUNT_W),
    .TAG_COUNT_W      (TAG_COUNT_W),
    .OUT_COUNT_W      (OUT_COUNT_W)
) checker_inst (
    .clk                (clk),
    .rst_n              (rst_n),
    .esp_lane_valid     (esp_lane_valid),
    .lane_esp_ready     (lane_esp_ready),
    .esp_lane_block     (esp_lane_block),
    .lane_esp_valid     (lane_esp_valid),
    .esp_lane_ready     (esp_lane_ready),
    .lane_esp_block     (lane_esp_block),
    .beat_count         (beat_count),
    .context_count      (context_count),
    .keystream_reserved (keystream_reserved),
    .keystream_ram_count(keystream_ram_count),
    .tags_open          (tags_open),
    .out_count          (out_count),
    .ring_out_valid     (ring_out_valid),
    .out_push           (out_push),
    .beat_pop           (beat_pop),
    .beat_op            (beat.op),
    .beat_key_index     (beat.key_index),
    .release_ptr        (release_ptr),
    .keystream_pop      (keystream_pop),
    .keystream_valid    (keystream_valid),
    .poly_out_valid     (poly_out_valid),
    .icv_valid          (icv_valid)
);

bind arr_chacha_lane arr_handshake_checker #(
    .WIDTH          ($bits(arr_chacha_pkg::chacha_lane_in_t)),
    .RESET_READY_LOW(1'b1)
) input_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (esp_lane_valid),
    .ready  (lane_esp_ready),
    .payload(esp_lane_block)
);

bind arr_chacha_lane arr_handshake_checker #(
    .WIDTH          ($bits(arr_chacha_pkg::chacha_lane_out_t)),
    .RESET_VALID_LOW(1'b1)
) output_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (lane_esp_valid),
    .ready  (esp_lane_ready),
    .payload(lane_esp_block)
);
