// The AES lane is a 28-stage AES pipeline with on-the-fly key expansion, GHASH and an output FIFO.
// Every accepted block flows through the pipeline at one per cycle and never stalls, because a
// block that makes an output beat is taken only when a FIFO entry is reserved for it. GCM tags
// leave from the GHASH fold a fixed number of cycles after the length block, and data beats are
// delayed by the same amount so that each tag follows its packet's last data beat. The HMAC
// framer offers CTR and CBC decrypt blocks on the HMAC port only in cycles in which it drives no
// stream block, and each result returns a fixed HMAC_PORT_LATENCY cycles later with no handshake.
module arr_aes_lane (
    input  logic               clk,
    // The bound checkers sample rst_n in their disable clauses, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               esp_lane_valid,
    output logic               lane_esp_ready,
    input  arr_pkg::lane_in_t  esp_lane_block,
    output logic               lane_esp_valid,
    input  logic               esp_lane_ready,
    output arr_pkg::lane_out_t lane_esp_block,
    input  logic               esp_lane_hmac_valid,
    input  arr_pkg::lane_in_t  esp_lane_hmac_block,
    output logic               lane_esp_hmac_valid,
    output arr_pkg::lane_out_t lane_esp_hmac_block
);

  import arr_pkg::*;
  import arr_aes_pkg::*;

  localparam int unsigned CREDIT_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned POWERS_COUNT_W = $clog2(POWERS_DEPTH + 1);
  localparam int unsigned FINISH_DELAY = 3;

  logic round_valid[ROUND_MAX+1];
  aes_stage_t round_stage[ROUND_MAX+1];
  logic [127:0] cipher_state;
  lane_side_t cipher_side;

  // Block into the pipeline, from the stream or the HMAC port
  logic stream_accept;
  logic hmac_accept;
  logic block_accept;
  lane_in_t lane_block;
  logic block_has_output;
  logic block_is_cipher;
  logic block_is_cbc;

  assign stream_accept = esp_lane_valid && lane_esp_ready;
  assign hmac_accept = esp_lane_hmac_valid;
  assign block_accept = stream_accept || hmac_accept;

  // The select uses only the stream handshake, so the HMAC valid stays off the wide mux
  assign lane_block = stream_accept ? esp_lane_block : esp_lane_hmac_block;

  assign block_is_cbc = (lane_block.op == LANE_OP_CBC_ENC) || (lane_block.op == LANE_OP_CBC_DEC);
  assign block_is_cipher = block_is_cbc || (lane_block.op == LANE_OP_J0) ||
      (lane_block.op == LANE_OP_DATA);
  assign block_has_output = stream_accept && (block_is_cbc ||
      (lane_block.op == LANE_OP_DATA) || (lane_block.op == LANE_OP_LEN));

  // Input stage
  aes_stage_t block_s0_next;
  logic [127:0] cipher_input;
  logic [127:0] whitening_key;

  always_comb begin
    block_s0_next.side.op = lane_block.op;
    block_s0_next.side.first = lane_block.first && !hmac_accept;
    block_s0_next.side.last = lane_block.last;
    block_s0_next.side.inbound = lane_block.inbound;
    block_s0_next.side.bytes = lane_block.bytes;
    block_s0_next.side.packet = lane_block.packet;
    block_s0_next.side.hmac = hmac_accept;
    block_s0_next.key_size = lane_block.key_size;
    block_s0_next.decrypt = (lane_block.op == LANE_OP_CBC_DEC);
    block_s0_next.cipher = block_is_cipher;

    // The side data is what the finish stage needs, which is the block to mask for CTR, the
    // chaining value for CBC decrypt or the ICV of the length block.
    unique case (lane_block.op)
      LANE_OP_J0, LANE_OP_DATA: cipher_input = lane_block.counter;
      LANE_OP_CBC_ENC: cipher_input = lane_block.data ^ lane_block.counter;
      default: cipher_input = lane_block.data;
    endcase
    unique case (lane_block.op)
      LANE_OP_CBC_DEC: block_s0_next.side.data = lane_block.counter;
      LANE_OP_LEN: block_s0_next.side.data = lane_block.icv;
      default: block_s0_next.side.data = lane_block.data;
    endcase

    if (block_s0_next.decrypt) begin
      block_s0_next.window = lane_block.key;
      unique case (lane_block.key_size)
        KEY_128: whitening_key = lane_block.key[255:128];
        KEY_192: whitening_key = lane_block.key[191:64];
        default: whitening_key = lane_block.key[127:0];
      endcase
    end else begin
      whitening_key = lane_block.key[255:128];
      unique case (lane_block.key_size)
        KEY_128: block_s0_next.window = {128'h0, lane_block.key[255:128]};
        KEY_192: block_s0_next.window = {64'h0, lane_block.key[255:64]};
        default: block_s0_next.window = lane_block.key;
      endcase
    end
    block_s0_next.state = block_is_cipher ? cipher_input ^ whitening_key : cipher_input;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid[0] <= 1'b0;
    end else begin
      round_valid[0] <= block_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (block_accept) begin
      round_stage[0] <= block_s0_next;
    end
  end

  // Round pipeline
  for (genvar position = 1; position <= ROUND_MAX; position++) begin : gen_round
    arr_aes_round #(
        .POSITION(position)
    ) round (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (round_valid[position-1]),
        .in_stage (round_stage[position-1]),
        .out_valid(round_valid[position]),
        .out_stage(round_stage[position])
    );
  end

  // Finish stage
  logic [127:0] cipher_mask;
  logic [127:0] ctr_output;

  logic finish_valid;
  logic finish_beat_valid;
  lane_out_t finish_beat;
  logic finish_start;
  logic finish_hash;
  logic finish_length;
  logic finish_mask_load;
  logic [127:0] finish_block;
  logic [127:0] finish_icv;
  logic finish_inbound;
  logic [LANE_PACKET_W-1:0] finish_packet;

  assign cipher_state = round_stage[ROUND_MAX].state;
  assign cipher_side  = round_stage[ROUND_MAX].side;
  assign cipher_mask  = byte_mask(cipher_side.bytes);
  assign ctr_output   = (cipher_side.data ^ cipher_state) & cipher_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid <= 1'b0;
    end else begin
      finish_valid <= round_valid[ROUND_MAX];
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid[ROUND_MAX]) begin
      finish_beat_valid <= 1'b0;
      finish_beat.tag_beat <= 1'b0;
      finish_beat.last <= cipher_side.last;
      finish_beat.bytes <= cipher_side.bytes;
      finish_beat.data <= cipher_state;
      finish_beat.icv_match <= 1'b0;
      finish_beat.packet <= cipher_side.packet;
      finish_start <= cipher_side.first && (cipher_side.op != LANE_OP_CBC_ENC) &&
          (cipher_side.op != LANE_OP_CBC_DEC);
      finish_hash <= 1'b0;
      finish_length <= (cipher_side.op == LANE_OP_LEN);
      finish_mask_load <= (cipher_side.op == LANE_OP_J0);
      finish_block <= cipher_state;
      finish_icv <= cipher_side.data;
      finish_inbound <= cipher_side.inbound;
      finish_packet <= cipher_side.packet;
      unique case (cipher_side.op)
        LANE_OP_DATA: begin
          finish_beat_valid <= !cipher_side.hmac;
          finish_beat.data <= ctr_output;
          finish_hash <= !cipher_side.hmac;
          finish_block <= cipher_side.inbound ? cipher_side.data & cipher_mask : ctr_output;
        end
        LANE_OP_CBC_ENC: begin
          finish_beat_valid <= 1'b1;
        end
        LANE_OP_CBC_DEC: begin
          finish_beat_valid <= !cipher_side.hmac;
          finish_beat.data  <= cipher_state ^ cipher_side.data;
        end
        LANE_OP_AAD, LANE_OP_LEN: begin
          finish_hash <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // HMAC port results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_esp_hmac_valid <= 1'b0;
    end else begin
      lane_esp_hmac_valid <= round_valid[ROUND_MAX] && cipher_side.hmac;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid[ROUND_MAX] && cipher_side.hmac) begin
      lane_esp_hmac_block.tag_beat <= 1'b0;
      lane_esp_hmac_block.icv_match <= 1'b0;
      lane_esp_hmac_block.last <= cipher_side.last;
      lane_esp_hmac_block.bytes <= cipher_side.bytes;
      lane_esp_hmac_block.data <= (cipher_side.op == LANE_OP_CBC_DEC) ?
          cipher_state ^ cipher_side.data : ctr_output;
      lane_esp_hmac_block.packet <= cipher_side.packet;
    end
  end

  // H power queue. The head is read while the start block is in the last round, so the powers
  // reach GHASH together with the block.
  localparam int unsigned POWERS_PTR_W = $clog2(POWERS_DEPTH);

  logic powers_push_valid;
  logic powers_read;
  logic [POWERS_PTR_W-1:0] powers_write_ptr;
  logic [POWERS_PTR_W-1:0] powers_read_ptr;
  logic [POWERS_COUNT_W-1:0] powers_count;
  hash_powers_t powers_push;
  logic [$bits(hash_powers_t)-1:0] powers_head;

  assign powers_push = '{
          h1: lane_block.hash_h1,
          h2: lane_block.hash_h2,
          h3: lane_block.hash_h3,
          h4: lane_block.hash_h4
      };
  assign powers_push_valid = stream_accept && lane_block.first && !block_is_cbc;
  assign powers_read = round_valid[ROUND_MAX] && cipher_side.first &&
      (cipher_side.op != LANE_OP_CBC_ENC) && (cipher_side.op != LANE_OP_CBC_DEC);

  arr_ram_1r1w #(
      .WIDTH($bits(hash_powers_t)),
      .DEPTH(POWERS_DEPTH)
  ) powers_queue (
      .clk(clk),
      .write_enable(powers_push_valid),
      .write_addr(powers_write_ptr),
      .write_data(powers_push),
      .read_enable(powers_read),
      .read_addr(powers_read_ptr),
      .read_data(powers_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      powers_write_ptr <= '0;
      powers_read_ptr <= '0;
      powers_count <= '0;
    end else begin
      if (powers_push_valid) begin
        powers_write_ptr <= powers_write_ptr + 1'b1;
      end
      if (powers_read) begin
        powers_read_ptr <= powers_read_ptr + 1'b1;
      end
      if (powers_push_valid != powers_read) begin
        powers_count <= powers_push_valid ? powers_count + 1'b1 : powers_count - 1'b1;
      end
    end
  end

  // GHASH and tag
  logic ghash_tag_valid;
  logic [127:0] ghash_tag;
  logic [127:0] ghash_icv;
  logic ghash_inbound;
  logic [LANE_PACKET_W-1:0] ghash_packet;

  arr_aes_ghash ghash (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (finish_valid),
      .in_start    (finish_start),
      .in_hash     (finish_hash),
      .in_length   (finish_length),
      .in_mask_load(finish_mask_load),
      .in_block    (finish_block),
      .in_powers   (hash_powers_t'(powers_head)),
      .in_icv      (finish_icv),
      .in_inbound  (finish_inbound),
      .in_packet   (finish_packet),
      .out_valid   (ghash_tag_valid),
      .out_tag     (ghash_tag),
      .out_icv     (ghash_icv),
      .out_inbound (ghash_inbound),
      .out_packet  (ghash_packet)
  );

  // Data beats wait as long as the tag takes
  logic delay_valid[FINISH_DELAY+1];
  lane_out_t delay_beat[FINISH_DELAY+1];

  assign delay_valid[0] = finish_valid && finish_beat_valid;
  assign delay_beat[0]  = finish_beat;

  for (genvar stage = 1; stage <= FINISH_DELAY; stage++) begin : gen_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_valid[stage] <= 1'b0;
      end else begin
        delay_valid[stage] <= delay_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (delay_valid[stage-1]) begin
        delay_beat[stage] <= delay_beat[stage-1];
      end
    end
  end

  // Tag and data merge, with the ICV compared over all 128 bits and no early exit
  logic merge_valid;
  lane_out_t merge_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else begin
      merge_valid <= ghash_tag_valid || delay_valid[FINISH_DELAY];
    end
  end

  always_ff @(posedge clk) begin
    if (ghash_tag_valid) begin
      merge_beat.tag_beat <= 1'b1;
      merge_beat.last <= 1'b1;
      merge_beat.bytes <= 5'd16;
      merge_beat.data <= ghash_tag;
      merge_beat.icv_match <= ghash_inbound && ((ghash_tag ^ ghash_icv) == 128'h0);
      merge_beat.packet <= ghash_packet;
    end else if (delay_valid[FINISH_DELAY]) begin
      merge_beat <= delay_beat[FINISH_DELAY];
    end
  end

  // Output FIFO
  logic [CREDIT_W-1:0] out_ram_count;

  arr_ram_fifo #(
      .T    (lane_out_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_data  (merge_beat),
      .out_valid(lane_esp_valid),
      .out_ready(esp_lane_ready),
      .out_data (lane_esp_block),
      .ram_count(out_ram_count)
  );

  // Output credits and input ready
  logic [CREDIT_W-1:0] credit_count;
  logic [CREDIT_W-1:0] credit_next;
  logic [POWERS_COUNT_W-1:0] powers_count_next;
  logic stream_ready_next;

  always_comb begin
    credit_next = credit_count;
    if (block_accept && block_has_output) begin
      credit_next = credit_next - 1'b1;
    end
    if (lane_esp_valid && esp_lane_ready) begin
      credit_next = credit_next + 1'b1;
    end
    powers_count_next = powers_count;
    if (powers_push_valid) begin
      powers_count_next = powers_count_next + 1'b1;
    end
    if (powers_read) begin
      powers_count_next = powers_count_next - 1'b1;
    end
  end

  assign stream_ready_next = (credit_next != '0) &&
      (powers_count_next < POWERS_COUNT_W'(POWERS_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count   <= CREDIT_W'(OUT_FIFO_DEPTH);
      lane_esp_ready <= 1'b0;
    end else begin
      credit_count   <= credit_next;
      lane_esp_ready <= stream_ready_next;
    end
  end

endmodule
