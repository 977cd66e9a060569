// AES pass of the HMAC framer, between its ingress and the HMAC stage. Blocks wait in a window
// of DEPTH entries in stream order and leave in that order once their lane result is in. AES-CTR
// and inbound AES-CBC blocks go to the HMAC port of a lane whose stream is idle as they arrive.
// An outbound AES-CBC packet takes one of CHAINS chains (arr_esp_hmac_chains) at its first data
// block, and the chains take turns at the lanes with one block each in flight. The port returns
// each result a fixed 30 cycles later with no handshake, in issue order, so a queue of window
// addresses pairs the results with their entries.
module arr_esp_hmac_aes
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter  int unsigned DEPTH    = 2048,
    parameter  int unsigned CHAINS   = 28,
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
    input  logic      [NUM_LANES-1:0] esp_lane_valid,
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
  logic chain_free_valid;

  assign block_cipher = packet_cipher && (ingress_aes_block.op == LANE_OP_DATA);
  assign encrypt_block = block_cipher && packet_encrypt;
  assign encrypt_first = encrypt_block && !data_seen;
  assign stream_block = block_cipher && !packet_encrypt;
  assign window_room = (window_count < COUNT_W'(DEPTH - 1));
  assign lane_free = !(&esp_lane_valid);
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
  logic [CHAIN_W-1:0] pick_chain;
  logic [INDEX_W-1:0] pick_addr;
  logic pick_valid;
  logic [CHAIN_W-1:0] send_chain;
  logic [127:0] send_value;
  logic [255:0] send_key;
  key_size_e send_key_size;
  logic chain_open;
  logic chain_result;

  assign chain_open   = intake && encrypt_first;
  assign chain_result = result_write && result_tag.encrypt;

  arr_esp_hmac_chains #(
      .CHAINS  (CHAINS),
      .INDEX_W (INDEX_W),
      .BLOCKS_W(BLOCKS_W)
  ) chains (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .chains_aes_free         (chain_free_valid),
      .aes_chains_open_valid   (chain_open),
      .aes_chains_open_addr    (tail),
      .aes_chains_open_blocks  (packet_blocks),
      .aes_chains_open_iv      (chain),
      .aes_chains_open_key     (ingress_aes_block.key),
      .aes_chains_open_key_size(ingress_aes_block.key_size),
      .aes_chains_tail         (tail),
      .chains_aes_pick_valid   (pick_valid),
      .aes_chains_pick         (pick),
      .chains_aes_pick_chain   (pick_chain),
      .chains_aes_pick_addr    (pick_addr),
      .aes_chains_send_chain   (send_chain),
      .chains_aes_send_value   (send_value),
      .chains_aes_send_key     (send_key),
      .chains_aes_send_key_size(send_key_size),
      .aes_chains_result_valid (chain_result),
      .aes_chains_result_chain (result_tag.chain),
      .aes_chains_result_data  (result_data)
  );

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
  assign text_read_addr = pick ? pick_addr : head;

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
      send_addr  <= pick_addr;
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
    send_block.counter = send_text ^ send_value;
    send_block.key = send_key;
    send_block.key_size = send_key_size;
  end

  // Lane issue: a chain block first, else a stream block, to the first lane whose stream is idle
  logic issue;
  logic lane_taken;

  assign issue = send_fire || stream_issue;

  always_comb begin
    lane_taken = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      esp_lane_hmac_valid[lane] = issue && !esp_lane_valid[lane] && !lane_taken;
      lane_taken = lane_taken || !esp_lane_valid[lane];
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
