// The ChaCha20-Poly1305 lane takes the framer's block stream and keeps it in a beat FIFO while
// the ChaCha20 ring makes the keystream blocks that the stream asks for at intake. A consumer
// then walks the beats in order: the setup beat takes block 0 as the Poly1305 key, data beats
// take a quarter of a keystream block each, and every block of the MAC input goes to Poly1305.
// Data beats wait in the output FIFO with a place for their packet's tag, which arrives later
// from Poly1305 and is compared with the ICV there.
module arr_chacha_lane (
    input  logic                             clk,
    // The bound checkers sample rst_n in their disable clauses, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             esp_lane_valid,
    output logic                             lane_esp_ready,
    input  arr_chacha_pkg::chacha_lane_in_t  esp_lane_block,
    output logic                             lane_esp_valid,
    input  logic                             esp_lane_ready,
    output arr_chacha_pkg::chacha_lane_out_t lane_esp_block
);

  import arr_pkg::*;
  import arr_chacha_pkg::*;

  localparam int unsigned BEAT_FIFO_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned CONTEXT_COUNT_W = $clog2(CONTEXTS + 1);
  localparam int unsigned KEYSTREAM_COUNT_W = $clog2(KEYSTREAM_DEPTH + 1);
  localparam int unsigned ICV_COUNT_W = $clog2(ICV_DEPTH + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [127:0] R_CLAMP = 128'h0ffffffc_0ffffffc_0ffffffc_0fffffff;

  // FIFO readies and counts left open belong to FIFOs whose pushes are bounded by credits
  /* verilator lint_off PINCONNECTEMPTY */

  // Intake
  logic block_accept;
  logic block_is_setup;
  logic block_is_data;
  logic block_is_length;

  assign block_accept = esp_lane_valid && lane_esp_ready;
  assign block_is_setup = (esp_lane_block.op == LANE_OP_J0);
  assign block_is_data = (esp_lane_block.op == LANE_OP_DATA);
  assign block_is_length = (esp_lane_block.op == LANE_OP_LEN);

  logic [CONTEXT_W-1:0] allocate_ptr;
  logic [CONTEXT_W-1:0] release_ptr;
  logic [CONTEXT_COUNT_W-1:0] context_count;
  logic [CONTEXT_W-1:0] intake_context;
  logic [31:0] intake_counter;
  logic [1:0] intake_quarter;
  chacha_context_t context_table[CONTEXTS];

  chacha_beat_t beat_push;
  logic request_push_valid;
  chacha_request_t request_push;
  chacha_icv_t icv_push;

  always_comb begin
    beat_push.op = esp_lane_block.op;
    beat_push.last = esp_lane_block.last;
    beat_push.inbound = esp_lane_block.inbound;
    beat_push.bytes = esp_lane_block.bytes;
    beat_push.quarter = block_is_data ? intake_quarter : 2'd0;
    beat_push.key_index = block_is_setup ? allocate_ptr : intake_context;
    beat_push.packet = esp_lane_block.packet;
    beat_push.data = esp_lane_block.data;

    request_push_valid = block_accept &&
        (block_is_setup || (block_is_data && (intake_quarter == 2'd0)));
    request_push.key_index = beat_push.key_index;
    request_push.counter = block_is_setup ? 32'd0 : intake_counter;

    icv_push.inbound = esp_lane_block.inbound;
    icv_push.packet = esp_lane_block.packet;
    icv_push.icv = esp_lane_block.icv;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocate_ptr   <= '0;
      intake_context <= '0;
      intake_counter <= 32'd1;
      intake_quarter <= '0;
    end else if (block_accept) begin
      if (block_is_setup) begin
        allocate_ptr   <= allocate_ptr + 1'b1;
        intake_context <= allocate_ptr;
        intake_counter <= 32'd1;
        intake_quarter <= '0;
      end else if (block_is_data) begin
        intake_quarter <= intake_quarter + 1'b1;
        if (intake_quarter == 2'd3) begin
          intake_counter <= intake_counter + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_accept && block_is_setup) begin
      context_table[allocate_ptr] <= '{key: esp_lane_block.key, nonce: esp_lane_block.nonce};
    end
  end

  // Beat FIFO
  logic beat_valid;
  logic beat_pop;
  chacha_beat_t beat;
  logic [BEAT_FIFO_COUNT_W-1:0] beat_count;

  arr_ram_fifo #(
      .T    (chacha_beat_t),
      .DEPTH(BEAT_DEPTH)
  ) beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_accept),
      .in_data  (beat_push),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .ram_count(beat_count)
  );

  // Keystream requests and the ring
  logic request_valid;
  logic request_pop;
  chacha_request_t request;
  logic [REQUEST_COUNT_W-1:0] request_count;

  arr_fifo #(
      .T    (chacha_request_t),
      .DEPTH(REQUEST_DEPTH)
  ) request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_push_valid),
      .in_ready (),
      .in_data  (request_push),
      .out_valid(request_valid),
      .out_ready(request_pop),
      .out_data (request),
      .count    (request_count)
  );

  logic [KEYSTREAM_COUNT_W-1:0] keystream_reserved;
  logic inject_valid;
  logic inject_ready;
  logic [CONTEXT_W-1:0] exit_context_index;
  logic ring_out_valid;
  logic [511:0] ring_out_keystream;

  logic request_take_valid;
  logic request_take_ready;
  chacha_inject_t inject;

  // The context lookup gets a register stage of its own ahead of the ring entry mux, because
  // the add of ring stage 0 follows that mux in the same cycle.
  assign request_take_valid = request_valid &&
      (keystream_reserved < KEYSTREAM_COUNT_W'(KEYSTREAM_DEPTH));
  assign request_pop = request_take_valid && request_take_ready;

  arr_reg_slice #(
      .T(chacha_inject_t)
  ) inject_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_take_valid),
      .in_ready (request_take_ready),
      .in_data  ('{request: request, keys: context_table[request.key_index]}),
      .out_valid(inject_valid),
      .out_ready(inject_ready),
      .out_data (inject)
  );

  arr_chacha_core core (
      .clk               (clk),
      .rst_n             (rst_n),
      .inject_valid      (inject_valid),
      .inject_ready      (inject_ready),
      .inject_request    (inject.request),
      .inject_context    (inject.keys),
      .exit_context_index(exit_context_index),
      .exit_context      (context_table[exit_context_index]),
      .out_valid         (ring_out_valid),
      .out_keystream     (ring_out_keystream)
  );

  logic keystream_valid;
  logic keystream_pop;
  logic [511:0] keystream;
  logic [KEYSTREAM_COUNT_W-1:0] keystream_ram_count;

  arr_ram_fifo #(
      .T    (logic [511:0]),
      .DEPTH(KEYSTREAM_DEPTH)
  ) keystream_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ring_out_valid),
      .in_data  (ring_out_keystream),
      .out_valid(keystream_valid),
      .out_ready(keystream_pop),
      .out_data (keystream),
      .ram_count(keystream_ram_count)
  );

  // ICVs in packet order
  logic icv_valid;
  chacha_icv_t icv_head;
  logic [ICV_COUNT_W-1:0] icv_count;
  logic poly_out_valid;
  logic [127:0] poly_out_tag;

  arr_fifo #(
      .T    (chacha_icv_t),
      .DEPTH(ICV_DEPTH)
  ) icv_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_accept && block_is_length),
      .in_ready (),
      .in_data  (icv_push),
      .out_valid(icv_valid),
      .out_ready(poly_out_valid),
      .out_data (icv_head),
      .count    (icv_count)
  );

  // Consumer
  logic poly_op_ready;
  logic poly_op_valid;
  poly_op_t poly_op;
  logic out_push;
  chacha_out_entry_t out_entry;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [TAG_COUNT_W-1:0] tags_open;
  logic tag_pop;
  logic out_room;
  logic tag_room;
  logic [127:0] key_quarter;
  logic [127:0] text_mask;
  logic [127:0] text_out;
  logic [127:0] text_in;

  always_comb begin
    out_room = (out_count < OUT_COUNT_W'(OUT_DEPTH));
    tag_room = (tags_open < TAG_COUNT_W'(TAG_DEPTH));
    key_quarter = keystream[511-128*beat.quarter-:128];
    text_mask = byte_mask(beat.bytes);
    text_in = beat.data & text_mask;
    text_out = (beat.data ^ key_quarter) & text_mask;

    beat_pop = 1'b0;
    keystream_pop = 1'b0;
    poly_op_valid = 1'b0;
    poly_op = '{kind: POLY_OP_BLOCK, last: 1'b0, s: '0, value: byte_reverse(text_in)};
    out_push = 1'b0;
    out_entry = '0;
    out_entry.beat.last = beat.last;
    out_entry.beat.bytes = beat.bytes;
    out_entry.beat.data = text_out;
    out_entry.beat.packet = beat.packet;

    if (beat_valid && poly_op_ready) begin
      unique case (beat.op)
        LANE_OP_J0: begin
          beat_pop = keystream_valid;
          keystream_pop = keystream_valid;
          poly_op.kind = POLY_OP_KEY;
          poly_op.value = byte_reverse(keystream[511:384]) & R_CLAMP;
          poly_op.s = byte_reverse(keystream[383:256]);
        end
        LANE_OP_DATA: begin
          beat_pop = keystream_valid && out_room;
          keystream_pop = beat_pop && (beat.last || (beat.quarter == 2'd3));
          out_push = beat_pop;
          if (!beat.inbound) begin
            poly_op.value = byte_reverse(text_out);
          end
        end
        LANE_OP_LEN: begin
          beat_pop = out_room && tag_room;
          out_push = beat_pop;
          out_entry.tag_slot = 1'b1;
          poly_op.last = 1'b1;
          poly_op.value = {3'b000, beat.data[63:3], 3'b000, beat.data[127:67]};
        end
        LANE_OP_AAD: beat_pop = 1'b1;
        // The lane has no CBC operations, so such a beat is dropped and never reaches Poly1305
        default: beat_pop = 1'b1;
      endcase
      poly_op_valid = beat_pop && (beat.op != LANE_OP_CBC_ENC) && (beat.op != LANE_OP_CBC_DEC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ptr <= '0;
      context_count <= '0;
      keystream_reserved <= '0;
      tags_open <= '0;
    end else begin
      if (beat_pop && (beat.op == LANE_OP_LEN)) begin
        release_ptr <= release_ptr + 1'b1;
      end
      if ((block_accept && block_is_setup) != (beat_pop && (beat.op == LANE_OP_LEN))) begin
        context_count <= (block_accept && block_is_setup) ? context_count + 1'b1 :
            context_count - 1'b1;
      end
      if (request_pop != keystream_pop) begin
        keystream_reserved <= request_pop ? keystream_reserved + 1'b1 : keystream_reserved - 1'b1;
      end
      if ((beat_pop && (beat.op == LANE_OP_LEN)) != tag_pop) begin
        tags_open <= tag_pop ? tags_open - 1'b1 : tags_open + 1'b1;
      end
    end
  end

  // Poly1305
  logic poly_in_valid;
  logic poly_in_ready;
  poly_op_t poly_in_op;

  arr_fifo #(
      .T    (poly_op_t),
      .DEPTH(POLY_OP_DEPTH)
  ) poly_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (poly_op_valid),
      .in_ready (poly_op_ready),
      .in_data  (poly_op),
      .out_valid(poly_in_valid),
      .out_ready(poly_in_ready),
      .out_data (poly_in_op),
      .count    ()
  );

  arr_chacha_poly poly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (poly_in_valid),
      .in_ready (poly_in_ready),
      .in_op    (poly_in_op),
      .out_valid(poly_out_valid),
      .out_tag  (poly_out_tag)
  );

  // Tag beat with the ICV compared over all 16 bytes and no early exit
  logic tag_beat_valid;
  chacha_lane_out_t tag_beat;
  logic [127:0] tag_bytes;

  assign tag_bytes = byte_reverse(poly_out_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_beat_valid <= 1'b0;
    end else begin
      tag_beat_valid <= poly_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (poly_out_valid) begin
      tag_beat.tag_beat <= 1'b1;
      tag_beat.last <= 1'b1;
      tag_beat.bytes <= 5'd16;
      tag_beat.data <= tag_bytes;
      tag_beat.icv_match <= icv_head.inbound && ((tag_bytes ^ icv_head.icv) == 128'h0);
      tag_beat.packet <= icv_head.packet;
    end
  end

  logic tag_valid;
  chacha_lane_out_t tag_head;

  arr_fifo #(
      .T    (chacha_lane_out_t),
      .DEPTH(TAG_DEPTH)
  ) tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_beat_valid),
      .in_ready (),
      .in_data  (tag_beat),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_head),
      .count    ()
  );

  // Output FIFO and merge
  logic out_head_valid;
  logic out_pop;
  chacha_out_entry_t out_head;
  logic merge_valid;
  logic merge_ready;
  chacha_lane_out_t merge_beat;

  arr_ram_fifo #(
      .T    (chacha_out_entry_t),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_data  (out_entry),
      .out_valid(out_head_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .ram_count(out_count)
  );

  assign merge_valid = out_head_valid && (!out_head.tag_slot || tag_valid);
  assign merge_beat = out_head.tag_slot ? tag_head : out_head.beat;
  assign out_pop = merge_valid && merge_ready;
  assign tag_pop = out_pop && out_head.tag_slot;

  arr_reg_slice #(
      .T(chacha_lane_out_t)
  ) out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_ready (merge_ready),
      .in_data  (merge_beat),
      .out_valid(lane_esp_valid),
      .out_ready(esp_lane_ready),
      .out_data (lane_esp_block)
  );

  // Input ready, one beat of margin on every count because ready is a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_esp_ready <= 1'b0;
    end else begin
      lane_esp_ready <= (beat_count < BEAT_FIFO_COUNT_W'(BEAT_DEPTH - 1)) &&
          (request_count < REQUEST_COUNT_W'(REQUEST_DEPTH - 1)) &&
          (context_count < CONTEXT_COUNT_W'(CONTEXTS - 1)) &&
          (icv_count < ICV_COUNT_W'(ICV_DEPTH - 1));
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
