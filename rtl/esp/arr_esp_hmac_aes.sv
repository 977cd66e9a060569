// AES pass of the HMAC framer, between its ingress and the HMAC stage. Every block of the
// stream waits in the pass queue in order, and the data blocks of an AES-CTR or inbound AES-CBC
// packet also go to the HMAC port of whichever AES lane has a free input cycle. A CBC block
// takes the block before it (the IV, sent as associated data, for the first) as its chaining
// value. The port has no handshake on its return side, so the result queue must always have
// room. It does, because every result in a lane or in the result queue belongs to a cipher
// block still in the pass queue, and the result queue is as deep as the pass queue. The lanes
// take the same fixed time, so results come back in issue order and pair with the pass queue
// head.
module arr_esp_hmac_aes
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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
    // Only the data of a result is used, the rest follows the block in the pass queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_out_t [NUM_LANES-1:0] lane_esp_hmac_block,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      aes_hmac_valid,
    input  logic                      hmac_aes_ready,
    output lane_in_t                  aes_hmac_block,
    output logic      [        127:0] aes_hmac_text
);

  // Block fields the HMAC stage reads
  typedef struct packed {
    lane_op_e                 op;
    logic                     inbound;
    logic                     cipher;
    logic [4:0]               bytes;
    logic [127:0]             data;
    logic [LANE_PACKET_W-1:0] packet;
  } pass_t;

  // Packet cipher, taken from the setup block
  logic packet_cipher;
  logic packet_cbc;
  logic packet_encrypt;
  logic [127:0] chain;
  // Only the cipher of the setup block is read here
  /* verilator lint_off UNUSEDSIGNAL */
  hmac_setup_t block_setup;
  /* verilator lint_on UNUSEDSIGNAL */

  assign block_setup = hmac_setup_t'(ingress_aes_block.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_cipher <= 1'b0;
      packet_cbc <= 1'b0;
      packet_encrypt <= 1'b0;
    end else if (aes_ingress_ready && ingress_aes_block.op == LANE_OP_J0) begin
      packet_cipher <= (block_setup.cipher == CIPHER_AES_CTR) ||
          (block_setup.cipher == CIPHER_AES_CBC);
      packet_cbc <= (block_setup.cipher == CIPHER_AES_CBC);
      packet_encrypt <= (block_setup.cipher == CIPHER_AES_CBC) && !ingress_aes_block.inbound;
    end
  end

  // Intake and lane issue
  logic [COUNT_W-1:0] pass_count;
  logic [COUNT_W-1:0] result_count;
  logic block_cipher;
  logic pass_room;
  logic lane_free;
  logic issue;
  logic result_valid_in;
  logic [127:0] result_data_in;
  logic encrypt_block;
  logic encrypt_wait;
  logic encrypt_follow;
  logic [COUNT_W-1:0] inflight;

  assign block_cipher = packet_cipher && (ingress_aes_block.op == LANE_OP_DATA);
  assign encrypt_block = block_cipher && packet_encrypt;
  assign pass_room = (pass_count < COUNT_W'(DEPTH - 1));
  assign lane_free = (|lane_esp_hmac_ready) &&
      (!encrypt_block || (inflight == '0 && !encrypt_wait));
  assign aes_ingress_ready = ingress_aes_valid && pass_room && (!block_cipher || lane_free);
  assign issue = aes_ingress_ready && block_cipher;

  // CBC encrypt chains on the ciphertext of the block before, so each block waits until the
  // lanes are empty and the first result back is its own
  // The last result of a packet can come back after the next packet's IV has set the chain,
  // so only a result with no other block taken since its issue becomes the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encrypt_wait <= 1'b0;
      encrypt_follow <= 1'b0;
      inflight <= '0;
    end else begin
      if (issue && encrypt_block) begin
        encrypt_wait <= 1'b1;
      end else if (result_valid_in) begin
        encrypt_wait <= 1'b0;
      end
      if (issue && encrypt_block) begin
        encrypt_follow <= 1'b1;
      end else if (aes_ingress_ready) begin
        encrypt_follow <= 1'b0;
      end
      if (issue != result_valid_in) begin
        inflight <= issue ? inflight + 1'b1 : inflight - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aes_ingress_ready && !encrypt_block) begin
      chain <= ingress_aes_block.data;
    end else if (encrypt_wait && encrypt_follow && result_valid_in) begin
      chain <= result_data_in;
    end
  end

  // The first lane with a free cycle takes the block
  logic lane_taken;

  always_comb begin
    lane_taken = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      esp_lane_hmac_valid[lane] = issue && lane_esp_hmac_ready[lane] && !lane_taken;
      lane_taken = lane_taken || lane_esp_hmac_ready[lane];
    end
  end

  always_comb begin
    esp_lane_hmac_block = ingress_aes_block;
    // An encrypt block goes as a counter block of zero data, which returns the ciphertext
    if (packet_encrypt) begin
      esp_lane_hmac_block.op = LANE_OP_DATA;
      esp_lane_hmac_block.data = '0;
      esp_lane_hmac_block.counter = ingress_aes_block.data ^ chain;
    end else if (packet_cbc) begin
      esp_lane_hmac_block.op = LANE_OP_CBC_DEC;
      esp_lane_hmac_block.counter = chain;
    end
  end

  // At most one lane answers in a cycle, because at most one block is issued in a cycle
  always_comb begin
    result_valid_in = |lane_esp_hmac_valid;
    result_data_in  = lane_esp_hmac_block[0].data;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      if (lane_esp_hmac_valid[lane]) begin
        result_data_in = lane_esp_hmac_block[lane].data;
      end
    end
  end

  // Pass and result queues
  logic pass_valid;
  logic pass_pop;
  pass_t pass_head;
  logic result_valid;
  logic result_pop;
  logic [127:0] result_head;

  arr_ram_fifo #(
      .T    (pass_t),
      .DEPTH(DEPTH)
  ) pass_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aes_ingress_ready),
      .in_data(pass_t
'{
          op: ingress_aes_block.op,
          inbound: ingress_aes_block.inbound,
          cipher: block_cipher,
          bytes: ingress_aes_block.bytes,
          data: ingress_aes_block.data,
          packet: ingress_aes_block.packet
      }
      ),
      .out_valid(pass_valid),
      .out_ready(pass_pop),
      .out_data(pass_head),
      .ram_count(pass_count)
  );

  arr_ram_fifo #(
      .T    (logic [127:0]),
      .DEPTH(DEPTH)
  ) result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid_in),
      .in_data  (result_data_in),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result_head),
      .ram_count(result_count)
  );

  // Output to the HMAC stage. Outbound the ciphertext is hashed and written, inbound the
  // ciphertext as read is hashed and the plaintext written.
  assign aes_hmac_valid = pass_valid && (!pass_head.cipher || result_valid);
  assign pass_pop = aes_hmac_valid && hmac_aes_ready;
  assign result_pop = pass_pop && pass_head.cipher;

  always_comb begin
    aes_hmac_block = '0;
    aes_hmac_block.op = pass_head.op;
    aes_hmac_block.inbound = pass_head.inbound;
    aes_hmac_block.bytes = pass_head.bytes;
    aes_hmac_block.packet = pass_head.packet;
    aes_hmac_block.data = (pass_head.cipher && !pass_head.inbound) ? result_head : pass_head.data;
    aes_hmac_text = pass_head.cipher ? result_head : pass_head.data;
  end

endmodule
