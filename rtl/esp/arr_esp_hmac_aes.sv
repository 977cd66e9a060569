// AES pass of the HMAC framer, between its ingress and the HMAC stage. Blocks wait in a window
// of DEPTH entries in stream order and leave in that order once their lane result is in. AES-CTR
// and inbound AES-CBC blocks go to the HMAC port of a free lane as they arrive. An outbound
// AES-CBC packet takes one of CHAINS chains at its first data block, and the chains take turns
// at the lanes with one block each in flight, because every block needs the ciphertext of the
// one before. The port returns each result a fixed 30 cycles later with no handshake, in issue
// order, so a queue of window addresses pairs the results with their entries.
module arr_esp_hmac_aes
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter  int unsigned DEPTH    = 2048,
    parameter  int unsigned CHAINS   = 24,
    localparam int unsigned INDEX_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned CHAIN_W  = $clog2(CHAINS),
    localparam int unsigned BLOCKS_W = LEN_W - 4
) (
    input  logic                      clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      ingress_aes_valid,
    output logic                      aes_ingress_ready,
    input  lane_in_t                  ingress_aes_block,
    output logic      [NUM_LANES-1:0] esp_lane_hmac_valid,
    input  logic      [NUM_LANES-1:0] lane_esp_hmac_ready,
    output lane_in_t                  esp_lane_hmac_block,
    input  logic      [NUM_LANES-1:0] lane_esp_hmac_valid,
    // Only the data of a result is used, the rest follows the block in the window
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_out_t [NUM_LANES-1:0] lane_esp_hmac_block,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      aes_hmac_valid,
    input  logic                      hmac_aes_ready,
    output lane_in_t                  aes_hmac_block,
    output logic      [        127:0] aes_hmac_text
);

  // Block fields the HMAC stage reads, besides the data
  typedef struct packed {
    lane_op_e                 op;
    logic                     inbound;
    logic                     cipher;
    logic [4:0]               bytes;
    logic [LANE_PACKET_W-1:0] packet;
  } meta_t;

  typedef struct packed {
    meta_t        meta;
    logic [127:0] text;
    logic [127:0] result;
  } out_t;

  // Lane result owner: window entry, and the chain for an encrypt block
  typedef struct packed {
    logic [INDEX_W-1:0] addr;
    logic               encrypt;
    logic [CHAIN_W-1:0] chain;
  } tag_t;

  localparam int unsigned OUT_DEPTH = 4;

  // Packet cipher, taken from the setup block
  logic packet_cipher;
  logic packet_cbc;
  logic packet_encrypt;
  logic [BLOCKS_W-1:0] packet_blocks;
  logic data_seen;
  logic [127:0] chain;
  // Only the cipher and text length of the setup block are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hmac_setup_t block_setup;
  /* verilator lint_on UNUSEDSIGNAL */

  assign block_setup = hmac_setup_t'(ingress_aes_block.data);

  // Window pointers
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W-1:0] head;
  logic [COUNT_W-1:0] window_count;
  logic [DEPTH-1:0] entry_done;

  // Intake
  logic block_cipher;
  logic encrypt_block;
  logic encrypt_first;
  logic stream_block;
  logic window_room;
  logic lane_free;
  logic intake;
  logic stream_issue;
  logic send_valid;
  logic send_fire;
  logic [CHAINS-1:0] chain_valid;
  logic [CHAIN_W-1:0] chain_free;
  logic chain_free_valid;

  assign block_cipher = packet_cipher && (ingress_aes_block.op == LANE_OP_DATA);
  assign encrypt_block = block_cipher && packet_encrypt;
  assign encrypt_first = encrypt_block && !data_seen;
  assign stream_block = block_cipher && !packet_encrypt;
  assign window_room = (window_count < COUNT_W'(DEPTH - 1));
  assign lane_free = |lane_esp_hmac_ready;
  assign send_fire = send_valid && lane_free;
  assign aes_ingress_ready = ingress_aes_valid && window_room &&
      (!stream_block || (lane_free && !send_fire)) && (!encrypt_first || chain_free_valid);
  assign intake = aes_ingress_ready;
  assign stream_issue = intake && stream_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_cipher <= 1'b0;
      packet_cbc <= 1'b0;
      packet_encrypt <= 1'b0;
    end else if (intake && ingress_aes_block.op == LANE_OP_J0) begin
      packet_cipher <= (block_setup.cipher == CIPHER_AES_CTR) ||
          (block_setup.cipher == CIPHER_AES_CBC);
      packet_cbc <= (block_setup.cipher == CIPHER_AES_CBC);
      packet_encrypt <= (block_setup.cipher == CIPHER_AES_CBC) && !ingress_aes_block.inbound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_seen <= 1'b0;
    end else if (intake) begin
      data_seen <= (ingress_aes_block.op == LANE_OP_DATA) ||
          (data_seen && ingress_aes_block.op != LANE_OP_J0);
    end
  end

  // The last block taken is the chaining value of a CBC decrypt block and the IV of a chain
  always_ff @(posedge clk) begin
    if (intake && ingress_aes_block.op == LANE_OP_J0) begin
      packet_blocks <= block_setup.text_len[LEN_W-1:4];
    end
    if (intake) begin
      chain <= ingress_aes_block.data;
    end
  end

  // Window RAMs. Done bits need no reset, because intake writes each entry's bit before the
  // output can reach it.
  logic output_read;
  logic result_write;
  tag_t result_tag;
  logic [127:0] result_data;
  logic pick;
  logic [INDEX_W-1:0] text_read_addr;
  meta_t meta_read;
  logic [127:0] text_read;
  logic [127:0] result_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= '0;
      head <= '0;
      window_count <= '0;
    end else begin
      if (intake) begin
        tail <= tail + 1'b1;
      end
      if (output_read) begin
        head <= head + 1'b1;
      end
      if (intake != output_read) begin
        window_count <= intake ? window_count + 1'b1 : window_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake) begin
      entry_done[tail] <= !block_cipher;
    end
    if (result_write) begin
      entry_done[result_tag.addr] <= 1'b1;
    end
  end

  arr_ram_1r1w #(
      .WIDTH($bits(meta_t)),
      .DEPTH(DEPTH)
  ) meta_ram (
      .clk(clk),
      .write_enable(intake),
      .write_addr(tail),
      .write_data(meta_t
'{
          op: ingress_aes_block.op,
          inbound: ingress_aes_block.inbound,
          cipher: block_cipher,
          bytes: ingress_aes_block.bytes,
          packet: ingress_aes_block.packet
      }
      ),
      .read_enable(output_read),
      .read_addr(head),
      .read_data(meta_read)
  );

  arr_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(DEPTH)
  ) text_ram (
      .clk         (clk),
      .write_enable(intake),
      .write_addr  (tail),
      .write_data  (ingress_aes_block.data),
      .read_enable (pick || output_read),
      .read_addr   (text_read_addr),
      .read_data   (text_read)
  );

  arr_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(DEPTH)
  ) result_ram (
      .clk         (clk),
      .write_enable(result_write),
      .write_addr  (result_tag.addr),
      .write_data  (result_data),
      .read_enable (output_read),
      .read_addr   (head),
      .read_data   (result_read)
  );

  // Chains
  logic [CHAINS-1:0] chain_busy;
  logic [CHAINS-1:0][INDEX_W-1:0] chain_next;
  logic [CHAINS-1:0][BLOCKS_W-1:0] chain_left;
  logic [CHAINS-1:0][127:0] chain_value;
  logic [CHAINS-1:0][255:0] chain_key;
  key_size_e [CHAINS-1:0] chain_key_size;
  logic [CHAINS-1:0] chain_ready;
  // The grant index alone selects the chain
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHAIN_W-1:0] pick_chain;
  logic pick_valid;
  logic chain_done;

  always_comb begin
    chain_free = '0;
    chain_free_valid = 1'b0;
    for (int index = CHAINS - 1; index >= 0; index--) begin
      if (!chain_valid[index]) begin
        chain_free = CHAIN_W'(index);
        chain_free_valid = 1'b1;
      end
    end
    // A chain's next block is in the window once the tail has passed it
    for (int index = 0; index < CHAINS; index++) begin
      chain_ready[index] = chain_valid[index] && !chain_busy[index] &&
          (chain_left[index] != '0) && (chain_next[index] != tail);
    end
  end

  arr_rr_arb #(
      .N(CHAINS)
  ) pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (chain_ready),
      .advance    (pick),
      .grant      (pick_grant),
      .grant_index(pick_chain),
      .grant_valid(pick_valid)
  );

  assign chain_done = result_write && result_tag.encrypt && (chain_left[result_tag.chain] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid <= '0;
      chain_busy  <= '0;
    end else begin
      if (intake && encrypt_first) begin
        chain_valid[chain_free] <= 1'b1;
      end
      if (chain_done) begin
        chain_valid[result_tag.chain] <= 1'b0;
      end
      if (pick) begin
        chain_busy[pick_chain] <= 1'b1;
      end
      if (result_write && result_tag.encrypt) begin
        chain_busy[result_tag.chain] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake && encrypt_first) begin
      chain_next[chain_free] <= tail;
      chain_left[chain_free] <= packet_blocks;
      chain_value[chain_free] <= chain;
      chain_key[chain_free] <= ingress_aes_block.key;
      chain_key_size[chain_free] <= ingress_aes_block.key_size;
    end
    if (pick) begin
      chain_next[pick_chain] <= chain_next[pick_chain] + 1'b1;
      chain_left[pick_chain] <= chain_left[pick_chain] - 1'b1;
    end
    if (result_write && result_tag.encrypt) begin
      chain_value[result_tag.chain] <= result_data;
    end
  end

  // The text RAM has one read port, so a pick and an output read take turns when both wait
  logic pick_wanted;
  logic output_wanted;
  logic output_turn;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_pending;

  assign pick_wanted = pick_valid && (!send_valid || send_fire);
  assign output_wanted = (window_count != '0) && entry_done[head] &&
      (32'(out_count) + 32'(out_pending) < 32'(OUT_DEPTH));
  assign pick = pick_wanted && (!output_wanted || !output_turn);
  assign output_read = output_wanted && (!pick_wanted || output_turn);
  assign text_read_addr = pick ? chain_next[pick_chain] : head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_turn <= 1'b0;
    end else if (pick_wanted && output_wanted) begin
      output_turn <= !output_turn;
    end
  end

  // Send stage: the picked block's text arrives a cycle after the pick and is held until a lane
  // is free
  logic text_fresh;
  logic [CHAIN_W-1:0] send_chain;
  logic [INDEX_W-1:0] send_addr;
  logic [127:0] send_text_held;
  logic [127:0] send_text;
  lane_in_t send_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
      text_fresh <= 1'b0;
    end else begin
      if (pick) begin
        send_valid <= 1'b1;
      end else if (send_fire) begin
        send_valid <= 1'b0;
      end
      text_fresh <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      send_chain <= pick_chain;
      send_addr  <= chain_next[pick_chain];
    end
    if (text_fresh) begin
      send_text_held <= text_read;
    end
  end

  // An encrypt block goes as a counter block of zero data, which returns the ciphertext
  always_comb begin
    send_text = text_fresh ? text_read : send_text_held;
    send_block = '0;
    send_block.op = LANE_OP_DATA;
    send_block.bytes = 5'd16;
    send_block.counter = send_text ^ chain_value[send_chain];
    send_block.key = chain_key[send_chain];
    send_block.key_size = chain_key_size[send_chain];
  end

  // Lane issue: a chain block first, else a stream block, to the first free lane
  logic issue;
  logic lane_taken;

  assign issue = send_fire || stream_issue;

  always_comb begin
    lane_taken = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      esp_lane_hmac_valid[lane] = issue && lane_esp_hmac_ready[lane] && !lane_taken;
      lane_taken = lane_taken || lane_esp_hmac_ready[lane];
    end
  end

  always_comb begin
    esp_lane_hmac_block = ingress_aes_block;
    if (send_fire) begin
      esp_lane_hmac_block = send_block;
    end else if (packet_cbc) begin
      esp_lane_hmac_block.op = LANE_OP_CBC_DEC;
      esp_lane_hmac_block.counter = chain;
    end
  end

  // Results, one a cycle at most, in issue order
  localparam int unsigned TAG_DEPTH = 32;

  logic result_valid_in;
  // Issue never outruns the fixed port latency, so the tag queue cannot fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_in_ready;
  logic tag_valid;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    result_valid_in = |lane_esp_hmac_valid;
    result_data = lane_esp_hmac_block[0].data;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      if (lane_esp_hmac_valid[lane]) begin
        result_data = lane_esp_hmac_block[lane].data;
      end
    end
  end

  arr_fifo #(
      .T    (tag_t),
      .DEPTH(TAG_DEPTH)
  ) tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(tag_in_ready),
      .in_data(tag_t
'{addr: send_fire ? send_addr : tail, encrypt: send_fire, chain: send_chain}
      ),
      .out_valid(tag_valid),
      .out_ready(result_valid_in),
      .out_data(result_tag),
      .count(tag_count)
  );

  assign result_write = result_valid_in;

  // Output to the HMAC stage. Outbound the ciphertext is hashed and written, inbound the
  // ciphertext as read is hashed and the plaintext written. Reads are made only with room in
  // the output queue.
  logic out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  out_t out_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending <= 1'b0;
    end else begin
      out_pending <= output_read;
    end
  end

  arr_fifo #(
      .T    (out_t),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_pending),
      .in_ready (out_in_ready),
      .in_data  ('{meta: meta_read, text: text_read, result: result_read}),
      .out_valid(out_valid),
      .out_ready(hmac_aes_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign aes_hmac_valid = out_valid;

  always_comb begin
    aes_hmac_block = '0;
    aes_hmac_block.op = out_head.meta.op;
    aes_hmac_block.inbound = out_head.meta.inbound;
    aes_hmac_block.bytes = out_head.meta.bytes;
    aes_hmac_block.packet = out_head.meta.packet;
    aes_hmac_block.data = (out_head.meta.cipher && !out_head.meta.inbound) ? out_head.result :
        out_head.text;
    aes_hmac_text = out_head.meta.cipher ? out_head.result : out_head.text;
  end

endmodule
