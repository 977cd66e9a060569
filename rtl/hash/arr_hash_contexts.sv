// Context table, chunk intake and block buffers of the hash cluster. Each context owns two
// block-sized halves of a byte-banked buffer, and a chunk is written through a byte rotator
// straight to its position, so no merge register is needed. The table tells the dispatcher
// which contexts have a block ready and describes the next block, padding included. An abort
// chunk stops a context's blocks, and the context is freed once no core holds it.
module arr_hash_contexts
  import arr_hash_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Open
    input  logic                                request_open_valid,
    output logic                                request_open_ready,
    output logic             [   CONTEXT_W-1:0] request_open_context,
    input  hash_alg_e                           request_open_alg,
    input  hash_mode_e                          request_open_mode,
    input  logic                                request_open_sa,
    // Chunks
    input  logic                                request_chunk_valid,
    output logic                                request_chunk_ready,
    input  hash_chunk_t                         request_chunk,
    output logic             [NUM_CONTEXTS-1:0] hash_lane_room,
    // Expected ICV bytes
    output logic                                contexts_result_icv_valid,
    output logic             [     CONTEXT_W:0] contexts_result_icv_addr,
    output logic             [           127:0] contexts_result_icv_data,
    output logic             [NUM_CONTEXTS-1:0] contexts_result_icv_complete,
    output logic             [NUM_CONTEXTS-1:0] contexts_result_for_sa,
    // Dispatch view
    output logic             [NUM_CONTEXTS-1:0] contexts_dispatch_available,
    output logic             [NUM_CONTEXTS-1:0] contexts_dispatch_continuable,
    output logic             [NUM_CONTEXTS-1:0] contexts_dispatch_ends_hash,
    input  logic                                dispatch_contexts_claim_valid,
    input  logic             [   CONTEXT_W-1:0] dispatch_contexts_claim_context,
    input  logic             [   CONTEXT_W-1:0] dispatch_contexts_lookup_context,
    output hash_block_info_t                    contexts_dispatch_block,
    input  logic                                dispatch_contexts_grant_valid,
    // Buffer reads
    input  logic                                loader_contexts_read_valid,
    input  logic             [   CONTEXT_W+3:0] loader_contexts_read_addr,
    output logic             [           127:0] contexts_loader_read_data,
    input  logic                                loader_contexts_free_valid,
    input  logic             [   CONTEXT_W-1:0] loader_contexts_free_context,
    // Ownership and lifetime
    input  logic                                dispatch_contexts_release_valid,
    input  logic             [   CONTEXT_W-1:0] dispatch_contexts_release_context,
    input  logic                                result_contexts_retire_valid,
    input  logic             [   CONTEXT_W-1:0] result_contexts_retire_context
);

  localparam int unsigned FILL_W = 9;
  localparam int unsigned BUFFER_DEPTH = NUM_CONTEXTS * 16;

  // Context state
  logic [NUM_CONTEXTS-1:0] context_open;
  logic [NUM_CONTEXTS-1:0] context_owned;
  logic [NUM_CONTEXTS-1:0] context_closed;
  logic [NUM_CONTEXTS-1:0] context_marker_done;
  logic [NUM_CONTEXTS-1:0] context_tail_done;
  logic [NUM_CONTEXTS-1:0] context_aborted;
  logic [NUM_CONTEXTS-1:0] context_icv_low;
  logic [NUM_CONTEXTS-1:0] context_icv_high;
  logic [NUM_CONTEXTS-1:0] context_sa;
  hash_alg_e context_alg[NUM_CONTEXTS];
  hash_mode_e context_mode[NUM_CONTEXTS];
  logic [LENGTH_W-1:0] context_length[NUM_CONTEXTS];
  logic [FILL_W-1:0] context_fill[NUM_CONTEXTS];

  function automatic logic [FILL_W-1:0] block_fill(input hash_alg_e alg);
    return {1'b0, block_bytes(alg)};
  endfunction

  // Per-context readiness
  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      logic [FILL_W-1:0] tail_room;
      tail_room = block_fill(context_alg[i]) - (wide(context_alg[i]) ? 9'd17 : 9'd9);
      if (context_mode[i] == HASH_STATE) begin
        tail_room = block_fill(context_alg[i]);
      end
      contexts_dispatch_continuable[i] = context_open[i] && !context_tail_done[i] &&
          !context_aborted[i] &&
          (context_closed[i] || (context_fill[i] >= block_fill(context_alg[i])));
      contexts_dispatch_available[i] = contexts_dispatch_continuable[i] && !context_owned[i];
      contexts_dispatch_ends_hash[i] = context_closed[i] &&
          (context_marker_done[i] || (context_fill[i] <= tail_room));
      contexts_result_icv_complete[i] = context_icv_low[i] &&
          (context_icv_high[i] || (icv_bytes(context_alg[i]) <= 7'd16));
    end
  end

  // Next block of the looked-up context
  always_comb begin
    logic [FILL_W-1:0] fill;
    logic [FILL_W-1:0] block;
    logic [LENGTH_W:0] message_bits_base;
    hash_alg_e alg;
    alg = context_alg[dispatch_contexts_lookup_context];
    fill = context_fill[dispatch_contexts_lookup_context];
    block = block_fill(alg);
    message_bits_base = {1'b0, context_length[dispatch_contexts_lookup_context]} +
        ((context_mode[dispatch_contexts_lookup_context] == HASH_PLAIN) ? '0 :
                                                                          (LENGTH_W + 1)'(block));

    contexts_dispatch_block.alg = alg;
    contexts_dispatch_block.mode = context_mode[dispatch_contexts_lookup_context];
    // The head of a data block is block-aligned, so the low nibbles of length and fill agree
    contexts_dispatch_block.head_word =
        context_length[dispatch_contexts_lookup_context][7:4] - fill[7:4];
    if (!wide(alg)) begin
      contexts_dispatch_block.head_word[3] = 1'b0;
    end
    contexts_dispatch_block.data_bytes = (fill >= block) ? block[7:0] : fill[7:0];
    contexts_dispatch_block.marker = context_closed[dispatch_contexts_lookup_context] &&
        (fill < block) && !context_marker_done[dispatch_contexts_lookup_context] &&
        (context_mode[dispatch_contexts_lookup_context] != HASH_STATE);
    contexts_dispatch_block.length =
        contexts_dispatch_ends_hash[dispatch_contexts_lookup_context] &&
        (context_mode[dispatch_contexts_lookup_context] != HASH_STATE);
    contexts_dispatch_block.bit_length = 40'(message_bits_base) << 3;
  end

  assign contexts_result_for_sa = context_sa;

  // Chunk intake
  logic chunk_valid;
  logic chunk_accept;
  hash_chunk_t chunk;
  logic [FILL_W-1:0] chunk_fill;
  logic [7:0] chunk_length;
  hash_alg_e chunk_alg;

  arr_reg_slice #(
      .T(hash_chunk_t)
  ) chunk_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_chunk_valid),
      .in_ready (request_chunk_ready),
      .in_data  (request_chunk),
      .out_valid(chunk_valid),
      .out_ready(chunk_accept),
      .out_data (chunk)
  );

  assign chunk_fill = context_fill[chunk.context_id];
  assign chunk_length = context_length[chunk.context_id][7:0];
  assign chunk_alg = context_alg[chunk.context_id];

  // A data chunk waits until its bytes fit in the two halves
  assign chunk_accept = chunk_valid && ((chunk.kind != CHUNK_DATA) ||
      ({4'b0, chunk.bytes} + chunk_fill <= {block_fill(
      chunk_alg
  ), 1'b0}));

  assign contexts_result_icv_valid = chunk_accept && (chunk.kind == CHUNK_ICV);
  assign contexts_result_icv_addr = {chunk.context_id, chunk.icv_half};
  assign contexts_result_icv_data = chunk.data;

  // Byte banks. Bank b holds byte b of every 16-byte word. A chunk at offset o lands in banks o
  // and up of its word and wraps into the low banks of the next word.
  logic data_write;
  logic [3:0] write_offset;
  logic [3:0] write_word;
  logic [3:0] write_word_next;

  assign data_write = chunk_accept && (chunk.kind == CHUNK_DATA);
  assign write_offset = chunk_length[3:0];
  assign write_word = wide(chunk_alg) ? chunk_length[7:4] : {1'b0, chunk_length[6:4]};
  assign write_word_next = wide(chunk_alg) ? write_word + 4'd1 : {1'b0, write_word[2:0] + 3'd1};

  // A bank of 512 bytes is exactly the wrapper's macro threshold, so it would be built from
  // flops with a 512-way read mux. We pad each bank word to 16 bits to put it on macros.
  localparam int unsigned BANK_W = 16;

  for (genvar bank = 0; bank < 16; bank++) begin : gen_bank
    logic [4:0] distance;
    logic [3:0] source_byte;
    logic bank_write;
    logic [3:0] bank_word;
    logic [BANK_W-1:0] bank_read_data;

    assign distance = 5'(bank) - {1'b0, write_offset};
    assign source_byte = distance[3:0];
    assign bank_write = data_write && ({1'b0, source_byte} < chunk.bytes);
    assign bank_word = distance[4] ? write_word_next : write_word;

    arr_ram_1r1w #(
        .WIDTH(BANK_W),
        .DEPTH(BUFFER_DEPTH)
    ) buffer (
        .clk         (clk),
        .write_enable(bank_write),
        .write_addr  ({chunk.context_id, bank_word}),
        .write_data  (BANK_W'(chunk.data[127-8*source_byte-:8])),
        .read_enable (loader_contexts_read_valid),
        .read_addr   (loader_contexts_read_addr),
        .read_data   (bank_read_data)
    );

    assign contexts_loader_read_data[127-8*bank-:8] = bank_read_data[7:0];

    // The padding byte is written as zero and never read
    logic unused_padding;

    assign unused_padding = ^bank_read_data[BANK_W-1:8];
  end

  // Free context for the next open, from the state after this cycle's events
  logic [NUM_CONTEXTS-1:0] open_next;
  logic open_fire;
  logic [CONTEXT_W-1:0] free_context;
  logic free_found;

  assign open_fire = request_open_valid && request_open_ready;

  always_comb begin
    open_next = context_open & ~(context_aborted & ~context_owned);
    if (result_contexts_retire_valid) begin
      open_next[result_contexts_retire_context] = 1'b0;
    end
    if (open_fire) begin
      open_next[request_open_context] = 1'b1;
    end
    free_found   = 1'b0;
    free_context = '0;
    for (int i = NUM_CONTEXTS - 1; i >= 0; i--) begin
      if (!open_next[i]) begin
        free_found   = 1'b1;
        free_context = CONTEXT_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open_ready   <= 1'b0;
      request_open_context <= '0;
    end else begin
      request_open_ready   <= free_found;
      request_open_context <= free_context;
    end
  end

  // Context updates. Every event names one context, and several may meet on one context.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_open <= '0;
      context_owned <= '0;
      context_closed <= '0;
      context_marker_done <= '0;
      context_tail_done <= '0;
      context_aborted <= '0;
      context_icv_low <= '0;
      context_icv_high <= '0;
      context_sa <= '0;
      hash_lane_room <= '0;
      for (int i = 0; i < NUM_CONTEXTS; i++) begin
        context_alg[i] <= HASH_SHA1;
        context_mode[i] <= HASH_PLAIN;
        context_length[i] <= '0;
        context_fill[i] <= '0;
      end
    end else begin
      context_open <= open_next;
      for (int i = 0; i < NUM_CONTEXTS; i++) begin
        logic [FILL_W-1:0] fill;
        fill = context_fill[i];
        if (loader_contexts_free_valid && (loader_contexts_free_context == CONTEXT_W'(i))) begin
          fill = (fill >= block_fill(context_alg[i])) ? fill - block_fill(context_alg[i]) : '0;
        end
        if (data_write && (chunk.context_id == CONTEXT_W'(i))) begin
          fill = fill + {4'b0, chunk.bytes};
          context_length[i] <= context_length[i] + LENGTH_W'(chunk.bytes);
          if (chunk.last) begin
            context_closed[i] <= 1'b1;
          end
        end
        context_fill[i]   <= fill;
        hash_lane_room[i] <= (fill + 9'd16 <= {block_fill(context_alg[i]), 1'b0});

        if (chunk_accept && (chunk.context_id == CONTEXT_W'(i))) begin
          if (chunk.kind == CHUNK_ABORT) begin
            context_aborted[i] <= 1'b1;
          end
          if ((chunk.kind == CHUNK_ICV) && !chunk.icv_half) begin
            context_icv_low[i] <= 1'b1;
          end
          if ((chunk.kind == CHUNK_ICV) && chunk.icv_half) begin
            context_icv_high[i] <= 1'b1;
          end
        end

        if (dispatch_contexts_claim_valid &&
            (dispatch_contexts_claim_context == CONTEXT_W'(i))) begin
          context_owned[i] <= 1'b1;
        end
        if (dispatch_contexts_release_valid &&
            (dispatch_contexts_release_context == CONTEXT_W'(i))) begin
          context_owned[i] <= 1'b0;
        end
        if (dispatch_contexts_grant_valid &&
            (dispatch_contexts_lookup_context == CONTEXT_W'(i))) begin
          if (contexts_dispatch_block.marker) begin
            context_marker_done[i] <= 1'b1;
          end
          if (contexts_dispatch_ends_hash[i]) begin
            context_tail_done[i] <= 1'b1;
          end
        end

        if (open_fire && (request_open_context == CONTEXT_W'(i))) begin
          context_owned[i] <= 1'b0;
          context_closed[i] <= 1'b0;
          context_marker_done[i] <= 1'b0;
          context_tail_done[i] <= 1'b0;
          context_aborted[i] <= 1'b0;
          context_icv_low[i] <= 1'b0;
          context_icv_high[i] <= 1'b0;
          context_sa[i] <= request_open_sa;
          context_alg[i] <= request_open_alg;
          context_mode[i] <= request_open_mode;
          context_length[i] <= '0;
          context_fill[i] <= '0;
          hash_lane_room[i] <= 1'b1;
        end
      end
    end
  end

endmodule
