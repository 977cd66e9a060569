// HMAC stage of the NULL and AES-CTR framer, in the place an AES lane takes for GCM. Each
// packet's setup block reads the SA's HMAC states and opens a hash context, and the AAD and
// data blocks then go to the hash cluster as chunks while the data passes on to the egress.
// Inbound, the ICV bytes behind the ciphertext are collected and sent as ICV chunks before the
// closing chunk, and the compare result comes back as the packet's tag beat. Outbound the
// truncated ICV leaves as one or two tag beats.
module arr_esp_hmac
  import arr_pkg::*;
  import arr_esp_pkg::*;
  import arr_hash_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 4
) (
    input  logic                                  clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  ingress_hmac_valid,
    output logic                                  hmac_ingress_ready,
    // Keys, counters and GHASH fields belong to the AES lane
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_in_t                              ingress_hmac_block,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  hmac_egress_valid,
    input  logic                                  egress_hmac_ready,
    output lane_out_t                             hmac_egress_block,
    output logic                                  esp_sa_auth_rd_valid,
    output logic             [    SA_ENTRY_W-1:0] esp_sa_auth_rd_entry,
    input  logic                                  sa_esp_auth_valid,
    input  sa_auth_t                              sa_esp_auth,
    // An error in the HMAC states is not yet reported by the framer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  sa_esp_auth_error,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  esp_hash_open_valid,
    input  logic                                  hash_esp_open_ready,
    input  logic             [     CONTEXT_W-1:0] hash_esp_open_context,
    output hash_open_t                            esp_hash_open,
    output logic                                  lane_hash_chunk_valid,
    input  logic                                  hash_lane_chunk_ready,
    output hash_chunk_t                           lane_hash_chunk,
    input  logic             [  NUM_CONTEXTS-1:0] hash_lane_room,
    input  logic                                  hash_esp_result_valid,
    output logic                                  esp_hash_result_ready,
    // One context is open at a time, so the result's context is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  hash_result_t                          hash_esp_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [3:0] {
    HMAC_SETUP,
    HMAC_AUTH,
    HMAC_OPEN,
    HMAC_STREAM,
    HMAC_ICV0,
    HMAC_ICV1,
    HMAC_CLOSE,
    HMAC_RESULT,
    HMAC_TAG1
  } hmac_state_e;

  // Occupancy is only seen by the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hmac_state_e state;
  auth_e auth;
  // Only the entry, algorithm and length of the setup block are used
  /* verilator lint_off UNUSEDSIGNAL */
  hmac_setup_t block_setup;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inbound;
  logic [LANE_PACKET_W-1:0] packet;
  logic [CONTEXT_W-1:0] context_id;
  sa_auth_t states;
  logic [LEN_W-1:0] text_left;
  logic [HMAC_ICV_MAX*8-1:0] icv;
  logic [5:0] icv_fill;
  logic [5:0] icv_len;
  logic [127:0] digest_tail;

  // Chunk and output pushes
  logic chunk_in_valid;
  logic chunk_in_ready;
  hash_chunk_t chunk;
  logic out_in_valid;
  logic out_in_ready;
  lane_out_t out_beat;

  logic block_take;
  logic [4:0] text_bytes;
  logic [4:0] icv_count;
  logic [127:0] icv_part;
  logic [HMAC_ICV_MAX*8-1:0] icv_next;
  logic stream_go;
  logic result_take;

  assign icv_len = auth_icv_bytes(auth);
  assign block_setup = hmac_setup_t'(ingress_hmac_block.data);

  always_comb begin
    // Bytes of this data block that are ciphertext, and the ICV bytes behind them
    text_bytes = (text_left >= LEN_W'(ingress_hmac_block.bytes)) ? ingress_hmac_block.bytes :
        5'(text_left);
    icv_count = ingress_hmac_block.bytes - text_bytes;
    icv_part = (ingress_hmac_block.data << (8 * text_bytes)) &
        ~({128{1'b1}} >> (8 * icv_count));
    icv_next = icv | ({icv_part, 128'd0} >> (8 * icv_fill));

    chunk = '0;
    chunk.context_id = context_id;
    chunk.kind = CHUNK_DATA;
    out_beat = '0;
    out_beat.packet = packet;
    chunk_in_valid = 1'b0;
    out_in_valid = 1'b0;
    block_take = 1'b0;
    stream_go = chunk_in_ready && out_in_ready && hash_lane_room[context_id];
    result_take = 1'b0;

    unique case (state)
      HMAC_SETUP: begin
        block_take = ingress_hmac_valid;
      end
      HMAC_STREAM: begin
        chunk.bytes = ingress_hmac_block.bytes;
        chunk.data  = ingress_hmac_block.data;
        if (ingress_hmac_block.op == LANE_OP_AAD) begin
          chunk_in_valid = ingress_hmac_valid && stream_go;
          block_take = chunk_in_valid;
        end else if (ingress_hmac_block.op == LANE_OP_DATA) begin
          chunk.bytes = text_bytes;
          chunk_in_valid = ingress_hmac_valid && stream_go && (text_bytes != '0);
          out_in_valid = chunk_in_valid;
          block_take = ingress_hmac_valid && stream_go;
          out_beat.bytes = text_bytes;
          out_beat.data = ingress_hmac_block.data;
        end
      end
      HMAC_ICV0: begin
        chunk.kind = CHUNK_ICV;
        chunk.bytes = 5'd16;
        chunk.data = icv[255:128];
        chunk_in_valid = hash_lane_room[context_id];
      end
      HMAC_ICV1: begin
        chunk.kind = CHUNK_ICV;
        chunk.bytes = 5'd16;
        chunk.icv_half = 1'b1;
        chunk.data = icv[127:0];
        chunk_in_valid = hash_lane_room[context_id];
      end
      HMAC_CLOSE: begin
        chunk.last = 1'b1;
        chunk.bytes = ingress_hmac_block.bytes;
        chunk.data = ingress_hmac_block.data;
        chunk_in_valid = ingress_hmac_valid && hash_lane_room[context_id];
        block_take = chunk_in_valid && chunk_in_ready;
      end
      HMAC_RESULT: begin
        result_take = hash_esp_result_valid && out_in_ready;
        out_in_valid = result_take;
        out_beat.tag_beat = 1'b1;
        out_beat.icv_match = inbound && hash_esp_result.icv_match;
        out_beat.last = inbound || (icv_len <= 6'd16);
        out_beat.bytes = inbound ? 5'd16 : ((icv_len >= 6'd16) ? 5'd16 : 5'(icv_len));
        out_beat.data = hash_esp_result.digest[STATE_W-1-:128];
      end
      HMAC_TAG1: begin
        out_in_valid = 1'b1;
        out_beat.tag_beat = 1'b1;
        out_beat.last = 1'b1;
        out_beat.bytes = 5'(icv_len - 6'd16);
        out_beat.data = digest_tail;
      end
      default: ;
    endcase
  end

  assign hmac_ingress_ready = block_take;
  assign esp_hash_result_ready = result_take;

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= HMAC_SETUP;
      esp_sa_auth_rd_valid <= 1'b0;
      esp_hash_open_valid <= 1'b0;
    end else begin
      esp_sa_auth_rd_valid <= 1'b0;
      unique case (state)
        HMAC_SETUP: begin
          if (ingress_hmac_valid) begin
            state <= HMAC_AUTH;
            esp_sa_auth_rd_valid <= 1'b1;
          end
        end
        HMAC_AUTH: begin
          if (sa_esp_auth_valid) begin
            state <= HMAC_OPEN;
            esp_hash_open_valid <= 1'b1;
          end
        end
        HMAC_OPEN: begin
          if (hash_esp_open_ready) begin
            state <= HMAC_STREAM;
            esp_hash_open_valid <= 1'b0;
          end
        end
        HMAC_STREAM: begin
          if (ingress_hmac_valid && ingress_hmac_block.op == LANE_OP_LEN) begin
            state <= inbound ? HMAC_ICV0 : HMAC_CLOSE;
          end
        end
        HMAC_ICV0: begin
          if (chunk_in_valid && chunk_in_ready) begin
            state <= (icv_len > 6'd16) ? HMAC_ICV1 : HMAC_CLOSE;
          end
        end
        HMAC_ICV1: begin
          if (chunk_in_valid && chunk_in_ready) begin
            state <= HMAC_CLOSE;
          end
        end
        HMAC_CLOSE: begin
          if (block_take) begin
            state <= HMAC_RESULT;
          end
        end
        HMAC_RESULT: begin
          if (result_take) begin
            state <= (!inbound && icv_len > 6'd16) ? HMAC_TAG1 : HMAC_SETUP;
          end
        end
        HMAC_TAG1: begin
          if (out_in_ready) begin
            state <= HMAC_SETUP;
          end
        end
        default: state <= HMAC_SETUP;
      endcase
    end
  end

  // Packet fields, auth states and the inbound ICV
  always_ff @(posedge clk) begin
    if (state == HMAC_SETUP && ingress_hmac_valid) begin
      auth <= block_setup.auth;
      inbound <= ingress_hmac_block.inbound;
      packet <= ingress_hmac_block.packet;
      esp_sa_auth_rd_entry <= block_setup.entry;
      text_left <= block_setup.text_len;
      icv <= '0;
      icv_fill <= '0;
    end
    if (state == HMAC_AUTH && sa_esp_auth_valid) begin
      states <= sa_esp_auth;
    end
    if (state == HMAC_OPEN && hash_esp_open_ready) begin
      context_id <= hash_esp_open_context;
    end
    if (state == HMAC_STREAM && block_take && ingress_hmac_block.op == LANE_OP_DATA) begin
      text_left <= text_left - LEN_W'(text_bytes);
      icv <= icv_next;
      icv_fill <= icv_fill + 6'(icv_count);
    end
    if (result_take) begin
      digest_tail <= hash_esp_result.digest[STATE_W-129-:128];
    end
  end

  always_comb begin
    esp_hash_open = '0;
    esp_hash_open.mode = inbound ? HASH_HMAC_IN : HASH_HMAC_OUT;
    esp_hash_open.alg = alg_of_auth(auth);
    esp_hash_open.inner_state = states.inner_state;
    esp_hash_open.outer_state = states.outer_state;
  end

  // Chunks leave through a slice, and the egress reads beats from a short FIFO
  arr_reg_slice #(
      .T(hash_chunk_t)
  ) chunk_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_in_valid),
      .in_ready (chunk_in_ready),
      .in_data  (chunk),
      .out_valid(lane_hash_chunk_valid),
      .out_ready(hash_lane_chunk_ready),
      .out_data (lane_hash_chunk)
  );

  arr_fifo #(
      .T    (lane_out_t),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_beat),
      .out_valid(hmac_egress_valid),
      .out_ready(egress_hmac_ready),
      .out_data (hmac_egress_block),
      .count    (out_count)
  );

endmodule
