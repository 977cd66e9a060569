// HMAC stage of the NULL and AES-CTR framer, in the place an AES lane takes for GCM. Each
// packet's setup block takes a slot, reads the SA's HMAC states and opens a hash context. The
// packet's chunks then wait in the slot's own queue and its output beats in one shared queue,
// so the intake moves on to the next packet while up to SLOTS hashes run side by side. The
// output keeps packet order: each packet's data beats are followed by its tag beats once its
// result is back (the ICV outbound, the compare result inbound).
module arr_esp_hmac
  import arr_pkg::*;
  import arr_esp_pkg::*;
  import arr_hash_pkg::*;
#(
    parameter  int unsigned SLOTS        = 16,
    parameter  int unsigned SLOT_DEPTH   = 128,
    parameter  int unsigned DATA_DEPTH   = 1024,
    localparam int unsigned SLOT_W       = $clog2(SLOTS),
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_DEPTH + 1),
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1)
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
    input  logic         [                 127:0] ingress_hmac_text,
    output logic         [(1<<LANE_PACKET_W)-1:0] hmac_egress_state_error,
    output logic                                  hmac_egress_valid,
    input  logic                                  egress_hmac_ready,
    output lane_out_t                             hmac_egress_block,
    output logic                                  esp_sa_auth_rd_valid,
    output logic         [        SA_ENTRY_W-1:0] esp_sa_auth_rd_entry,
    input  logic                                  sa_esp_auth_valid,
    input  sa_auth_t                              sa_esp_auth,
    input  logic                                  sa_esp_auth_error,
    output logic                                  esp_hash_open_valid,
    input  logic                                  hash_esp_open_ready,
    input  logic         [         CONTEXT_W-1:0] hash_esp_open_context,
    output hash_open_t                            esp_hash_open,
    output logic                                  lane_hash_chunk_valid,
    input  logic                                  hash_lane_chunk_ready,
    output hash_chunk_t                           lane_hash_chunk,
    input  logic         [      NUM_CONTEXTS-1:0] hash_lane_room,
    input  logic                                  hash_esp_result_valid,
    output logic                                  esp_hash_result_ready,
    // Only the first 32 digest bytes can be an ICV
    /* verilator lint_off UNUSEDSIGNAL */
    input  hash_result_t                          hash_esp_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    INTAKE_SETUP,
    INTAKE_AUTH,
    INTAKE_OPEN,
    INTAKE_STREAM,
    INTAKE_ICV0,
    INTAKE_ICV1,
    INTAKE_CLOSE
  } intake_state_e;

  typedef enum logic [1:0] {
    OUTPUT_DATA,
    OUTPUT_TAG0,
    OUTPUT_TAG1
  } output_state_e;

  // Per-slot packet record, written when the context opens
  typedef struct packed {
    logic                     inbound;
    logic [5:0]               icv_len;
    logic [LANE_PACKET_W-1:0] packet;
  } slot_info_t;

  // Slots are taken at the intake and released at the output, both in packet order. The
  // intake slot moves on when the packet's closing chunk is queued.
  logic [SLOT_W-1:0] intake_slot;
  logic [SLOT_W-1:0] output_slot;
  logic [SLOT_W:0] slots_used;
  logic slot_take;
  logic intake_done;
  logic slot_release;

  slot_info_t [SLOTS-1:0] slot_info;
  logic [SLOTS-1:0] slot_result;
  logic [SLOTS-1:0] slot_match;
  logic [SLOTS-1:0][HMAC_ICV_MAX*8-1:0] slot_icv;
  logic [NUM_CONTEXTS-1:0][SLOT_W-1:0] context_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_slot <= '0;
      output_slot <= '0;
      slots_used  <= '0;
    end else begin
      if (intake_done) begin
        intake_slot <= intake_slot + 1'b1;
      end
      if (slot_release) begin
        output_slot <= output_slot + 1'b1;
      end
      if (slot_take != slot_release) begin
        slots_used <= slot_take ? slots_used + 1'b1 : slots_used - 1'b1;
      end
    end
  end

  // Intake
  intake_state_e intake_state;
  logic inbound;
  auth_e auth;
  logic [LANE_PACKET_W-1:0] packet;
  logic [CONTEXT_W-1:0] context_id;
  sa_auth_t states;
  logic [LEN_W-1:0] text_left;
  logic [HMAC_ICV_MAX*8-1:0] icv;
  logic [5:0] icv_fill;
  logic [5:0] icv_len;
  // Only the entry, algorithm and length of the setup block are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hmac_setup_t block_setup;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [SLOTS-1:0][SLOT_COUNT_W-1:0] slot_count;
  logic [DATA_COUNT_W-1:0] data_count;
  logic chunk_room;
  logic data_room;
  logic chunk_push;
  hash_chunk_t chunk_word;
  logic data_push;
  lane_out_t data_beat;
  logic block_take;
  logic [4:0] text_bytes;
  logic [4:0] icv_count;
  logic [127:0] icv_part;
  logic [HMAC_ICV_MAX*8-1:0] icv_next;

  assign icv_len = auth_icv_bytes(auth);
  assign block_setup = hmac_setup_t'(ingress_hmac_block.data);
  assign chunk_room = (slot_count[intake_slot] < SLOT_COUNT_W'(SLOT_DEPTH - 1));
  assign data_room = (data_count < DATA_COUNT_W'(DATA_DEPTH - 1));
  assign slot_take = (intake_state == INTAKE_SETUP) && ingress_hmac_valid &&
      (slots_used < (SLOT_W + 1)'(SLOTS));

  always_comb begin
    // Bytes of a data block that are ciphertext, and the ICV bytes behind them
    text_bytes = (text_left >= LEN_W'(ingress_hmac_block.bytes)) ? ingress_hmac_block.bytes :
        5'(text_left);
    icv_count = ingress_hmac_block.bytes - text_bytes;
    icv_part = (ingress_hmac_block.data << (8 * text_bytes)) & ~({128{1'b1}} >> (8 * icv_count));
    icv_next = icv | ({icv_part, 128'd0} >> (8 * icv_fill));

    chunk_word = '0;
    chunk_word.context_id = context_id;
    chunk_word.kind = CHUNK_DATA;
    chunk_word.bytes = ingress_hmac_block.bytes;
    chunk_word.data = ingress_hmac_block.data;
    data_beat = '0;
    data_beat.packet = packet;
    data_beat.bytes = text_bytes;
    data_beat.data = ingress_hmac_text;
    data_beat.last = (text_left == LEN_W'(text_bytes));
    chunk_push = 1'b0;
    data_push = 1'b0;
    block_take = 1'b0;

    unique case (intake_state)
      INTAKE_SETUP: begin
        block_take = slot_take;
      end
      INTAKE_STREAM: begin
        if (ingress_hmac_block.op == LANE_OP_AAD) begin
          block_take = ingress_hmac_valid && chunk_room;
          chunk_push = block_take;
        end else if (ingress_hmac_block.op == LANE_OP_DATA) begin
          block_take = ingress_hmac_valid && chunk_room && data_room;
          chunk_word.bytes = text_bytes;
          chunk_push = block_take && (text_bytes != '0);
          data_push = chunk_push;
        end
      end
      INTAKE_ICV0: begin
        chunk_word.kind = CHUNK_ICV;
        chunk_word.bytes = 5'd16;
        chunk_word.data = icv[255:128];
        chunk_push = chunk_room;
      end
      INTAKE_ICV1: begin
        chunk_word.kind = CHUNK_ICV;
        chunk_word.bytes = 5'd16;
        chunk_word.icv_half = 1'b1;
        chunk_word.data = icv[127:0];
        chunk_push = chunk_room;
      end
      INTAKE_CLOSE: begin
        chunk_word.last = 1'b1;
        block_take = ingress_hmac_valid && chunk_room;
        chunk_push = block_take;
      end
      default: ;
    endcase
  end

  assign hmac_ingress_ready = block_take;
  assign intake_done = (intake_state == INTAKE_CLOSE) && block_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state <= INTAKE_SETUP;
      esp_sa_auth_rd_valid <= 1'b0;
      esp_hash_open_valid <= 1'b0;
    end else begin
      esp_sa_auth_rd_valid <= slot_take;
      unique case (intake_state)
        INTAKE_SETUP: begin
          if (slot_take) begin
            intake_state <= INTAKE_AUTH;
          end
        end
        INTAKE_AUTH: begin
          if (sa_esp_auth_valid) begin
            intake_state <= INTAKE_OPEN;
            esp_hash_open_valid <= 1'b1;
          end
        end
        INTAKE_OPEN: begin
          if (hash_esp_open_ready) begin
            intake_state <= INTAKE_STREAM;
            esp_hash_open_valid <= 1'b0;
          end
        end
        INTAKE_STREAM: begin
          if (ingress_hmac_valid && ingress_hmac_block.op == LANE_OP_LEN) begin
            intake_state <= inbound ? INTAKE_ICV0 : INTAKE_CLOSE;
          end
        end
        INTAKE_ICV0: begin
          if (chunk_push) begin
            intake_state <= (icv_len > 6'd16) ? INTAKE_ICV1 : INTAKE_CLOSE;
          end
        end
        INTAKE_ICV1: begin
          if (chunk_push) begin
            intake_state <= INTAKE_CLOSE;
          end
        end
        INTAKE_CLOSE: begin
          if (block_take) begin
            intake_state <= INTAKE_SETUP;
          end
        end
        default: intake_state <= INTAKE_SETUP;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (slot_take) begin
      auth <= block_setup.auth;
      inbound <= ingress_hmac_block.inbound;
      packet <= ingress_hmac_block.packet;
      esp_sa_auth_rd_entry <= block_setup.entry;
      text_left <= block_setup.text_len;
      icv <= '0;
      icv_fill <= '0;
    end
    if (intake_state == INTAKE_AUTH && sa_esp_auth_valid) begin
      states <= sa_esp_auth;
    end
    if (intake_state == INTAKE_OPEN && hash_esp_open_ready) begin
      context_id <= hash_esp_open_context;
    end
    if (intake_state == INTAKE_STREAM && block_take && ingress_hmac_block.op == LANE_OP_DATA) begin
      text_left <= text_left - LEN_W'(text_bytes);
      icv <= icv_next;
      icv_fill <= icv_fill + 6'(icv_count);
    end
  end

  // A packet whose states failed their check still runs, so the output stays in step, and the
  // egress turns its status into uncorrectable memory error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hmac_egress_state_error <= '0;
    end else if (intake_state == INTAKE_AUTH && sa_esp_auth_valid) begin
      hmac_egress_state_error[packet] <= sa_esp_auth_error;
    end
  end

  always_comb begin
    esp_hash_open = '0;
    esp_hash_open.mode = inbound ? HASH_HMAC_IN : HASH_HMAC_OUT;
    esp_hash_open.alg = alg_of_auth(auth);
    esp_hash_open.inner_state = states.inner_state;
    esp_hash_open.outer_state = states.outer_state;
  end

  // Slot records
  logic open_done;

  assign open_done = (intake_state == INTAKE_OPEN) && hash_esp_open_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_result <= '0;
    end else begin
      if (hash_esp_result_valid) begin
        slot_result[context_slot[hash_esp_result.context_id]] <= 1'b1;
      end
      if (slot_release) begin
        slot_result[output_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_done) begin
      slot_info[intake_slot] <= '{inbound: inbound, icv_len: icv_len, packet: packet};
      context_slot[hash_esp_open_context] <= intake_slot;
    end
    if (hash_esp_result_valid) begin
      slot_match[context_slot[hash_esp_result.context_id]] <= hash_esp_result.icv_match;
      slot_icv[context_slot[hash_esp_result.context_id]] <=
          hash_esp_result.digest[STATE_W-1-:HMAC_ICV_MAX*8];
    end
  end

  // Every result belongs to an open slot, which has room for it
  assign esp_hash_result_ready = 1'b1;

  // Chunk queues, one per slot
  logic [SLOTS-1:0] queue_valid;
  logic [SLOTS-1:0] queue_pop;
  hash_chunk_t [SLOTS-1:0] queue_head;
  logic [SLOTS-1:0] pump_request;
  logic [SLOTS-1:0] pump_grant;
  logic [SLOT_W-1:0] pump_index;
  logic pump_any;
  logic chunk_in_ready;
  logic [SLOTS-1:0] chunk_pending;
  logic chunk_landed_valid;
  logic [SLOT_W-1:0] chunk_landed_slot;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    arr_ram_fifo #(
        .T    (hash_chunk_t),
        .DEPTH(SLOT_DEPTH)
    ) chunk_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (chunk_push && intake_slot == SLOT_W'(slot)),
        .in_data  (chunk_word),
        .out_valid(queue_valid[slot]),
        .out_ready(queue_pop[slot]),
        .out_data (queue_head[slot]),
        .ram_count(slot_count[slot])
    );

    // A context without room for a whole chunk would block every chunk behind it at the port.
    // The room bit only counts chunks the cluster has taken, so a slot waits with its next
    // chunk until the last one has landed and shows in the bit.
    assign pump_request[slot] = queue_valid[slot] && !chunk_pending[slot] &&
        hash_lane_room[queue_head[slot].context_id];
  end

  // One chunk per slot between the pump and the room bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_pending <= '0;
      chunk_landed_valid <= 1'b0;
    end else begin
      chunk_pending <= (chunk_pending & ~(chunk_landed_valid ? SLOTS'(1) << chunk_landed_slot : '0)) |
          queue_pop;
      chunk_landed_valid <= lane_hash_chunk_valid && hash_lane_chunk_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_hash_chunk_valid && hash_lane_chunk_ready) begin
      chunk_landed_slot <= context_slot[lane_hash_chunk.context_id];
    end
  end

  arr_rr_arb #(
      .N(SLOTS)
  ) pump_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pump_request),
      .advance    (pump_any && chunk_in_ready),
      .grant      (pump_grant),
      .grant_index(pump_index),
      .grant_valid(pump_any)
  );

  assign queue_pop = pump_grant & {SLOTS{chunk_in_ready}};

  arr_reg_slice #(
      .T(hash_chunk_t)
  ) chunk_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pump_any),
      .in_ready (chunk_in_ready),
      .in_data  (queue_head[pump_index]),
      .out_valid(lane_hash_chunk_valid),
      .out_ready(hash_lane_chunk_ready),
      .out_data (lane_hash_chunk)
  );

  // Output beats in packet order
  logic data_valid;
  logic data_pop;
  // Queued data beats never carry a tag or a match
  /* verilator lint_off UNUSEDSIGNAL */
  lane_out_t data_head;
  /* verilator lint_on UNUSEDSIGNAL */
  output_state_e output_state;
  logic out_valid;
  logic out_ready;
  lane_out_t out_beat;
  slot_info_t head_info;
  // Occupancy is only seen by the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_ram_fifo #(
      .T    (lane_out_t),
      .DEPTH(DATA_DEPTH)
  ) data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_data  (data_beat),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .ram_count(data_count)
  );

  assign head_info = slot_info[output_slot];

  always_comb begin
    out_beat = '0;
    out_beat.packet = head_info.packet;
    out_valid = 1'b0;
    data_pop = 1'b0;
    unique case (output_state)
      OUTPUT_DATA: begin
        out_valid = data_valid;
        out_beat.bytes = data_head.bytes;
        out_beat.data = data_head.data;
        data_pop = data_valid && out_ready;
      end
      OUTPUT_TAG0: begin
        out_valid = slot_result[output_slot];
        out_beat.tag_beat = 1'b1;
        out_beat.icv_match = head_info.inbound && slot_match[output_slot];
        out_beat.last = head_info.inbound || (head_info.icv_len <= 6'd16);
        out_beat.bytes = (head_info.inbound || head_info.icv_len >= 6'd16) ? 5'd16 :
            5'(head_info.icv_len);
        out_beat.data = slot_icv[output_slot][255:128];
      end
      OUTPUT_TAG1: begin
        out_valid = 1'b1;
        out_beat.tag_beat = 1'b1;
        out_beat.last = 1'b1;
        out_beat.bytes = 5'(head_info.icv_len - 6'd16);
        out_beat.data = slot_icv[output_slot][127:0];
      end
      default: ;
    endcase
  end

  assign slot_release = out_valid && out_ready && out_beat.tag_beat && out_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_state <= OUTPUT_DATA;
    end else if (out_valid && out_ready) begin
      unique case (output_state)
        OUTPUT_DATA: begin
          if (data_head.last) begin
            output_state <= OUTPUT_TAG0;
          end
        end
        OUTPUT_TAG0: begin
          output_state <= out_beat.last ? OUTPUT_DATA : OUTPUT_TAG1;
        end
        OUTPUT_TAG1: begin
          output_state <= OUTPUT_DATA;
        end
        default: output_state <= OUTPUT_DATA;
      endcase
    end
  end

  arr_fifo #(
      .T    (lane_out_t),
      .DEPTH(2)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_beat),
      .out_valid(hmac_egress_valid),
      .out_ready(egress_hmac_ready),
      .out_data (hmac_egress_block),
      .count    (out_count)
  );

endmodule
