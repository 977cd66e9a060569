// Lane ingress: issues the payload reads of up to READ_AHEAD jobs ahead of the lane, fetches
// each job's keys one job ahead, and feeds the lane one block per cycle (J0, AAD, data, length).
// A 32-byte read beat gives two data blocks. Outbound the ESP trailer is merged into the last
// blocks, inbound the ICV is cut from the end of the stream and sent with the length block.
// The HMAC framer (HMAC set) sends a setup block in place of J0, the ESP header and IV as AAD,
// the inbound ICV as data behind the ciphertext, and the ESN high word in the length block.
module arr_esp_ingress
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter bit          HMAC        = 1'b0,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned READ_AHEAD  = 4,
    parameter int unsigned KEY_AHEAD   = 2
) (
    input  logic                                     clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     select_ingress_valid,
    output logic                                     ingress_select_ready,
    input  esp_dispatched_t                          select_ingress_job,
    output logic                                     ingress_select_dequeue_valid,
    output logic            [             LEN_W-1:0] ingress_select_dequeue_bytes,
    output logic                                     esp_dma_rd_cmd_valid,
    input  logic                                     dma_esp_rd_cmd_ready,
    output dma_cmd_t                                 esp_dma_rd_cmd,
    input  logic                                     dma_esp_rd_data_valid,
    output logic                                     esp_dma_rd_data_ready,
    input  dma_rd_beat_t                             dma_esp_rd_data,
    output logic                                     ingress_key_request,
    input  logic                                     key_ingress_grant,
    output logic                                     esp_sa_key_rd_valid,
    output logic            [        SA_ENTRY_W-1:0] esp_sa_key_rd_entry,
    input  logic                                     sa_esp_key_valid,
    input  sa_keys_t                                 sa_esp_keys,
    input  logic                                     sa_esp_key_error,
    input  logic                                     drbg_ingress_rand_valid,
    output logic                                     ingress_drbg_rand_ready,
    input  rand_word_t                               drbg_ingress_rand_word,
    output logic                                     esp_lane_valid,
    input  logic                                     lane_esp_ready,
    output lane_in_t                                 esp_lane_block,
    output logic                                     ingress_egress_valid,
    input  logic                                     egress_ingress_ready,
    output esp_dispatched_t                          ingress_egress_job,
    output logic            [     LANE_PACKET_W-1:0] ingress_egress_packet,
    output logic            [(1<<LANE_PACKET_W)-1:0] ingress_egress_read_error,
    output logic            [(1<<LANE_PACKET_W)-1:0] ingress_egress_key_error
);

  typedef struct packed {
    logic [255:0] cipher_key;
    logic [255:0] decrypt_key;
    logic [127:0] hash_h1;
    logic [127:0] hash_h2;
    logic [127:0] hash_h3;
    logic [127:0] hash_h4;
    logic         error;
  } lane_keys_t;

  typedef enum logic [2:0] {
    FEED_J0,
    FEED_AAD,
    FEED_IV,
    FEED_DATA,
    FEED_LEN
  } feed_state_e;

  // Fields that the read and key stages need ahead of the feeder
  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [SA_ENTRY_W-1:0] entry;
    logic [SG_COUNT_W-1:0] src_sg_count;
    logic [ADDR_W-1:0]     src_addr;
    logic [LEN_W-1:0]      read_offset;
    logic [LEN_W-1:0]      read_len;
  } read_request_t;

  localparam int unsigned RECORD_DEPTH = 1 << $clog2(QUEUE_DEPTH + READ_AHEAD + KEY_AHEAD);
  localparam int unsigned FEED_COUNT_W = $clog2(KEY_AHEAD + 1);

  // Occupancies and the key FIFO ready are only seen by the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic [$clog2(READ_AHEAD+1)-1:0] read_wait_count;
  logic [$clog2(KEY_AHEAD+1)-1:0] key_count;
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_ram_count;
  logic key_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FEED_COUNT_W-1:0] feed_count;

  // Job records. The stages take the jobs in order and only the feeder reads a whole record,
  // so each record goes into a RAM FIFO on arrival and leaves it at the feeder. The queue
  // and read-wait FIFOs carry the few fields that are needed earlier.
  logic select_take;
  logic record_valid;
  logic feed_pop;
  esp_dispatched_t job;

  assign select_take = select_ingress_valid && ingress_select_ready;

  arr_ram_fifo #(
      .T    (esp_dispatched_t),
      .DEPTH(RECORD_DEPTH)
  ) record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_take),
      .in_data  (select_ingress_job),
      .out_valid(record_valid),
      .out_ready(feed_pop),
      .out_data (job),
      .ram_count(record_ram_count)
  );

  // Job queue
  logic queue_valid;
  logic queue_pop;
  read_request_t queue_in;
  read_request_t queue_head;

  always_comb begin
    queue_in.job = select_ingress_job.hit.job;
    queue_in.entry = select_ingress_job.hit.entry;
    queue_in.src_sg_count = select_ingress_job.src_sg_count;
    queue_in.src_addr = select_ingress_job.src_addr;
    queue_in.read_offset = select_ingress_job.read_offset;
    queue_in.read_len = select_ingress_job.read_len;
  end

  arr_fifo #(
      .T    (read_request_t),
      .DEPTH(QUEUE_DEPTH)
  ) queue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_ingress_valid),
      .in_ready (ingress_select_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  // Payload read commands, issued as soon as a job is queued
  logic read_wait_ready;
  logic cmd_in_ready;
  logic needs_read;
  dma_cmd_t read_cmd;

  assign needs_read = (queue_head.read_len != '0);
  assign queue_pop  = queue_valid && read_wait_ready && (!needs_read || cmd_in_ready);

  always_comb begin
    read_cmd = '0;
    read_cmd.job = queue_head.job;
    read_cmd.sg_count = queue_head.src_sg_count;
    read_cmd.addr = queue_head.src_addr;
    read_cmd.offset = queue_head.read_offset;
    read_cmd.length = queue_head.read_len;
  end

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid && read_wait_ready && needs_read),
      .in_ready (cmd_in_ready),
      .in_data  (read_cmd),
      .out_valid(esp_dma_rd_cmd_valid),
      .out_ready(dma_esp_rd_cmd_ready),
      .out_data (esp_dma_rd_cmd)
  );

  logic read_wait_valid;
  logic read_wait_pop;
  logic [SA_ENTRY_W-1:0] read_wait_entry;

  arr_fifo #(
      .T    (logic [SA_ENTRY_W-1:0]),
      .DEPTH(READ_AHEAD)
  ) read_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid && (!needs_read || cmd_in_ready)),
      .in_ready (read_wait_ready),
      .in_data  (queue_head.entry),
      .out_valid(read_wait_valid),
      .out_ready(read_wait_pop),
      .out_data (read_wait_entry),
      .count    (read_wait_count)
  );

  // Key fetch, one job ahead of the feeder
  logic feed_ready;
  logic feed_valid;
  logic keys_valid;
  lane_keys_t keys;

  // A key port shared with another ingress may hold the fetch back for a cycle
  assign ingress_key_request = read_wait_valid && feed_ready;
  assign read_wait_pop = ingress_key_request && key_ingress_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_sa_key_rd_valid <= 1'b0;
    end else begin
      esp_sa_key_rd_valid <= read_wait_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (read_wait_pop) begin
      esp_sa_key_rd_entry <= read_wait_entry;
    end
  end

  // Jobs whose keys were asked for and that have not left the feeder
  assign feed_ready = (feed_count != FEED_COUNT_W'(KEY_AHEAD));
  assign feed_valid = (feed_count != '0) && record_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_count <= '0;
    end else if (read_wait_pop != feed_pop) begin
      feed_count <= read_wait_pop ? feed_count + 1'b1 : feed_count - 1'b1;
    end
  end

  // Every queued job has a key read behind it, so this FIFO cannot overflow
  arr_fifo #(
      .T    (lane_keys_t),
      .DEPTH(KEY_AHEAD)
  ) key_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sa_esp_key_valid),
      .in_ready(key_in_ready),
      .in_data(lane_keys_t
'{
          cipher_key: sa_esp_keys.cipher_key,
          decrypt_key: sa_esp_keys.decrypt_key,
          hash_h1: sa_esp_keys.hash_h1,
          hash_h2: sa_esp_keys.hash_h2,
          hash_h3: sa_esp_keys.hash_h3,
          hash_h4: sa_esp_keys.hash_h4,
          error: sa_esp_key_error
      }
      ),
      .out_valid(keys_valid),
      .out_ready(feed_pop),
      .out_data(keys),
      .count(key_count)
  );

  // Read data slice
  logic beat_valid;
  logic beat_ready;
  // Job and slot of the read beats are for attribution only
  /* verilator lint_off UNUSEDSIGNAL */
  dma_rd_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_reg_slice #(
      .T(dma_rd_beat_t)
  ) beat_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_esp_rd_data_valid),
      .in_ready (esp_dma_rd_data_ready),
      .in_data  (dma_esp_rd_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // Feeder
  feed_state_e feed_state;
  logic [LANE_PACKET_W-1:0] packet;
  logic [31:0] block_counter;
  logic [LEN_W-1:0] text_left;
  logic [LEN_W-1:0] stream_left;
  logic [4:0] trailer_sent;
  logic half;
  logic [127:0] icv;
  logic [4:0] icv_fill;
  logic lane_in_ready;
  logic [(1<<LANE_PACKET_W)-1:0] read_error;
  logic [(1<<LANE_PACKET_W)-1:0] key_error;
  logic iv_pending;
  logic cbc_inbound;
  logic cbc_outbound;
  logic iv_random;
  logic [127:0] iv_block;
  esp_dispatched_t egress_job;

  logic start;
  logic data_needed;
  logic last_half;
  logic [4:0] block_bytes;
  logic [4:0] stream_bytes;
  logic [4:0] payload_bytes;
  logic [127:0] half_data;
  logic [127:0] text_le;
  logic [127:0] icv_bytes;
  logic [127:0] icv_next;
  logic [4:0] trailer_index;
  logic icv_only;
  logic block_valid;
  logic consume;
  lane_in_t block;

  // An inbound CBC packet of the HMAC framer reads its IV as the first stream block
  assign cbc_inbound = HMAC && job.hit.inbound && (job.hit.cipher == CIPHER_AES_CBC);
  // An outbound CBC packet sends its IV as a second AAD block, behind the ESP header
  assign cbc_outbound = HMAC && !job.hit.inbound && (job.hit.cipher == CIPHER_AES_CBC);
  assign iv_random = cbc_outbound && job.iv_drbg;

  assign start = (feed_state == FEED_J0) && feed_valid && keys_valid && egress_ingress_ready &&
      lane_in_ready && (!iv_random || drbg_ingress_rand_valid);
  assign ingress_drbg_rand_ready = start && iv_random;

  always_comb begin
    block_bytes = (text_left >= LEN_W'(16)) ? 5'd16 : 5'(text_left);
    stream_bytes = (stream_left >= LEN_W'(16)) ? 5'd16 : 5'(stream_left);
    data_needed = (stream_left != '0);
    payload_bytes = data_needed ? stream_bytes : 5'd0;
    half_data = half ? beat.data[255:128] : beat.data[127:0];
    last_half = half || (beat.bytes <= 6'd16);
    icv_only = job.hit.inbound && (text_left == '0);

    // Outbound plaintext: payload, then padding 1, 2, 3, the pad length and the next header
    text_le = half_data;
    trailer_index = '0;
    if (!job.hit.inbound) begin
      for (int index = 0; index < 16; index++) begin
        if (5'(index) >= payload_bytes) begin
          trailer_index = (5'(index) - payload_bytes) + trailer_sent;
          if (trailer_index < 5'(job.pad_len)) begin
            text_le[8*index+:8] = 8'(trailer_index) + 8'd1;
          end else if (trailer_index == 5'(job.pad_len)) begin
            text_le[8*index+:8] = 8'(job.pad_len);
          end else begin
            text_le[8*index+:8] = job.next_header;
          end
        end
      end
    end

    // Inbound ICV: the stream bytes behind the ciphertext, collected over two halves
    icv_bytes = '0;
    for (int index = 0; index < 16; index++) begin
      if (5'(index) < stream_bytes) begin
        icv_bytes[8*index+:8] = half_data[8*index+:8];
      end
    end
    icv_next = icv | ((icv_bytes >> (8 * block_bytes)) << (8 * icv_fill));

    // A key word that failed its check must not reach the lane, and neither may the text,
    // because a zero or near-correct key would let the written output reveal either one.
    // The job still runs through the lane to keep it in step, and fails at the egress.
    if (keys.error) begin
      text_le = '0;
    end

    // Lane block
    block = '0;
    block.inbound = job.hit.inbound;
    block.key_size = job.key_size;
    if (!keys.error) begin
      block.key = cbc_inbound ? keys.decrypt_key : keys.cipher_key;
      block.hash_h1 = keys.hash_h1;
      block.hash_h2 = keys.hash_h2;
      block.hash_h3 = keys.hash_h3;
      block.hash_h4 = keys.hash_h4;
    end
    block.packet = packet;
    // The SA record keeps the salt little-endian, so its first nonce byte sits in bits [7:0]
    block.counter = {swap_word(job.salt), job.iv[63:0], block_counter};
    block_valid = 1'b0;
    consume = 1'b0;
    unique case (feed_state)
      FEED_J0: begin
        block.op = LANE_OP_J0;
        block.first = 1'b1;
        block.counter = {swap_word(job.salt), job.iv[63:0], 32'd1};
        if (HMAC) begin
          block.data = hmac_setup_t'{
              entry: job.hit.entry,
              auth: job.auth,
              cipher: job.hit.cipher,
              text_len: job.text_len,
              reserved: '0
          };
        end
        block_valid = start;
      end
      FEED_AAD: begin
        block.op = LANE_OP_AAD;
        if (HMAC) begin
          block.bytes = 5'(ESP_HDR_BYTES) + ((job.hit.cipher == CIPHER_AES_CTR) ? 5'd8 : 5'd0);
          block.data  = {job.spi, job.seq[31:0], job.iv[63:0]};
        end else if (job.esn) begin
          block.bytes = 5'd12;
          block.data  = {job.spi, job.seq[63:32], job.seq[31:0], 32'd0};
        end else begin
          block.bytes = 5'd8;
          block.data  = {job.spi, job.seq[31:0], 64'd0};
        end
        block_valid = lane_in_ready;
      end
      FEED_IV: begin
        block.op = LANE_OP_AAD;
        block.bytes = 5'd16;
        block.data = iv_block;
        block_valid = lane_in_ready;
      end
      FEED_DATA: begin
        block.op = iv_pending ? LANE_OP_AAD : LANE_OP_DATA;
        block.last = (text_left <= LEN_W'(16));
        block.bytes = block_bytes;
        block.data = swap_block(text_le);
        if (icv_only) begin
          consume = beat_valid;
        end else begin
          block_valid = lane_in_ready && (beat_valid || !data_needed);
          consume = block_valid && data_needed;
        end
      end
      FEED_LEN: begin
        block.op   = LANE_OP_LEN;
        block.last = 1'b1;
        if (HMAC) begin
          block.bytes = job.esn ? 5'd4 : 5'd0;
          block.data  = {job.seq[63:32], 96'd0};
        end else begin
          block.data = {job.esn ? 64'd96 : 64'd64, 64'(job.text_len) << 3};
          block.icv  = swap_block(icv);
        end
        block_valid = lane_in_ready;
      end
      default: ;
    endcase
  end

  assign beat_ready = consume && last_half;
  assign feed_pop = (feed_state == FEED_LEN) && lane_in_ready;
  assign ingress_egress_valid = start;
  assign ingress_egress_job = egress_job;

  // A random IV goes into the frame behind the ESP header. A fault word fails the job, which
  // then runs on to keep the stream in step and writes nothing, like a key that failed its
  // check.
  always_comb begin
    egress_job = job;
    if (iv_random) begin
      for (int words = 5; words <= 15; words++) begin
        if (job.ip_len == FRAME_LEN_W'(4 * words)) begin
          egress_job.frame[32*words+64+:128] = swap_block(drbg_ingress_rand_word.data);
        end
      end
      if (drbg_ingress_rand_word.fault) begin
        egress_job.status = ST_FAULT_CHECK;
      end
    end
  end
  assign ingress_egress_packet = packet;
  assign ingress_select_dequeue_valid = feed_pop;
  assign ingress_select_dequeue_bytes = job.text_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_state <= FEED_J0;
      packet <= '0;
      read_error <= '0;
      key_error <= '0;
    end else begin
      unique case (feed_state)
        FEED_J0: begin
          if (start) begin
            feed_state <= FEED_AAD;
            read_error[packet] <= 1'b0;
            key_error[packet] <= keys.error || (iv_random && drbg_ingress_rand_word.fault);
          end
        end
        FEED_AAD: begin
          if (lane_in_ready) begin
            feed_state <= cbc_outbound ? FEED_IV : FEED_DATA;
          end
        end
        FEED_IV: begin
          if (lane_in_ready) begin
            feed_state <= FEED_DATA;
          end
        end
        FEED_DATA: begin
          if (consume && beat.error) begin
            read_error[packet] <= 1'b1;
          end
          if (icv_only || !job.hit.inbound || HMAC) begin
            if ((consume || block_valid) &&
                ((job.hit.inbound && stream_left == LEN_W'(stream_bytes)) ||
                 (!job.hit.inbound && text_left == LEN_W'(block_bytes)))) begin
              feed_state <= FEED_LEN;
            end
          end
        end
        FEED_LEN: begin
          if (lane_in_ready) begin
            feed_state <= FEED_J0;
            packet <= packet + 1'b1;
          end
        end
        default: feed_state <= FEED_J0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      text_left <= (HMAC && job.hit.inbound) ? job.read_len : job.text_len;
      stream_left <= job.read_len;
      trailer_sent <= '0;
      half <= 1'b0;
      icv <= '0;
      icv_fill <= '0;
      block_counter <= HMAC ? 32'd1 : 32'd2;
      iv_pending <= cbc_inbound;
      iv_block <= iv_random ? drbg_ingress_rand_word.data : swap_block(job.iv);
    end
    if (feed_state == FEED_DATA && consume) begin
      iv_pending <= 1'b0;
    end
    if (feed_state == FEED_DATA && (block_valid || consume)) begin
      text_left <= text_left - LEN_W'(block_bytes);
      if (block_valid) begin
        block_counter <= block_counter + 32'd1;
      end
      if (consume) begin
        stream_left <= stream_left - LEN_W'(stream_bytes);
        half <= !last_half;
      end
      if (!job.hit.inbound) begin
        trailer_sent <= trailer_sent + (block_bytes - payload_bytes);
      end else if (consume) begin
        icv <= icv_next;
        icv_fill <= icv_fill + (stream_bytes - block_bytes);
      end
    end
  end

  arr_reg_slice #(
      .T(lane_in_t)
  ) lane_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_valid),
      .in_ready (lane_in_ready),
      .in_data  (block),
      .out_valid(esp_lane_valid),
      .out_ready(lane_esp_ready),
      .out_data (esp_lane_block)
  );

  assign ingress_egress_read_error = read_error;
  assign ingress_egress_key_error  = key_error;

endmodule
