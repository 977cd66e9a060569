// ChaCha20-Poly1305 lane block stream, sizes and internal layouts
package arr_chacha_pkg;

  import arr_pkg::LANE_PACKET_W;
  import arr_pkg::lane_op_e;

  // Lane block stream. Byte order follows the AES lane: the first byte of a block, key,
  // nonce, ICV or tag sits in the top bits.
  typedef struct packed {
    lane_op_e                 op;
    logic                     first;
    logic                     last;
    logic                     inbound;
    logic [4:0]               bytes;
    logic [127:0]             data;
    logic [255:0]             key;
    logic [95:0]              nonce;
    logic [127:0]             icv;
    logic [LANE_PACKET_W-1:0] packet;
  } chacha_lane_in_t;

  // The output beats are the AES lane's, so the framer's egress takes either lane
  typedef arr_pkg::lane_out_t chacha_lane_out_t;

  // Buffer sizes
  localparam int unsigned BEAT_DEPTH = 64;
  localparam int unsigned REQUEST_DEPTH = 16;
  localparam int unsigned CONTEXTS = 8;
  localparam int unsigned CONTEXT_W = $clog2(CONTEXTS);
  localparam int unsigned KEYSTREAM_DEPTH = 16;
  localparam int unsigned ICV_DEPTH = 16;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned OUT_DEPTH = 64;
  localparam int unsigned POLY_OP_DEPTH = 8;
  localparam int unsigned POLY_S_DEPTH = 4;

  // ChaCha20 ring
  localparam int unsigned RING_STAGES = 10;
  localparam int unsigned RING_PASSES = 8;
  localparam int unsigned PASS_W = 3;
  localparam logic [127:0] CHACHA_CONSTANTS = 128'h6b206574_79622d32_3320646e_61707865;

  // Poly1305 limbs: ten of 13 bits, so 2^130 falls on a limb edge
  localparam int unsigned LIMBS = 10;
  localparam int unsigned LIMB_W = 13;
  localparam int unsigned WIDE_LIMB_W = 14;
  localparam int unsigned SUM_LIMB_W = 17;
  localparam int unsigned POLY_LANES = 5;
  localparam int unsigned POLY_LANE_W = 3;
  localparam int unsigned POWERS = 5;
  localparam int unsigned POWER_SETS = 2;

  typedef logic [LIMBS-1:0][WIDE_LIMB_W-1:0] poly_value_t;
  typedef logic [LIMBS-1:0][LIMB_W-1:0] poly_block_t;
  typedef logic [LIMBS-1:0][SUM_LIMB_W-1:0] poly_sum_t;

  // Beat FIFO entry
  typedef struct packed {
    lane_op_e                 op;
    logic                     last;
    logic                     inbound;
    logic [4:0]               bytes;
    logic [1:0]               quarter;
    logic [CONTEXT_W-1:0]     key_index;
    logic [LANE_PACKET_W-1:0] packet;
    logic [127:0]             data;
  } chacha_beat_t;

  // Keystream request
  typedef struct packed {
    logic [CONTEXT_W-1:0] key_index;
    logic [31:0]          counter;
  } chacha_request_t;

  // Ring slot
  typedef struct packed {
    logic [PASS_W-1:0]    pass;
    logic [CONTEXT_W-1:0] key_index;
    logic [31:0]          counter;
    logic [15:0][31:0]    state;
  } chacha_slot_t;

  typedef struct packed {
    logic [255:0] key;
    logic [95:0]  nonce;
  } chacha_context_t;

  typedef struct packed {
    chacha_request_t request;
    chacha_context_t keys;
  } chacha_inject_t;

  // Poly1305 operations: the one-time key of a packet, or one 16-byte block as a
  // little-endian integer without its 2^128 bit
  typedef enum logic {
    POLY_OP_KEY,
    POLY_OP_BLOCK
  } poly_op_e;

  typedef struct packed {
    poly_op_e     kind;
    logic         last;
    logic [127:0] s;
    logic [127:0] value;
  } poly_op_t;

  typedef enum logic [1:0] {
    POLY_DEST_LANE,
    POLY_DEST_POWER,
    POLY_DEST_FOLD
  } poly_dest_e;

  typedef struct packed {
    poly_dest_e             dest;
    logic [POLY_LANE_W-1:0] index;
    logic                   set;
    logic                   last;
  } poly_tag_t;

  // ICV and packet details waiting for the tag
  typedef struct packed {
    logic                     inbound;
    logic [LANE_PACKET_W-1:0] packet;
    logic [127:0]             icv;
  } chacha_icv_t;

  // Output FIFO entry: a data beat, or the place of the packet's tag
  typedef struct packed {
    logic             tag_slot;
    chacha_lane_out_t beat;
  } chacha_out_entry_t;

  function automatic logic [127:0] byte_reverse(input logic [127:0] block);
    logic [127:0] reversed;
    for (int index = 0; index < 16; index++) begin
      reversed[8*index+:8] = block[8*(15-index)+:8];
    end
    return reversed;
  endfunction

  function automatic logic [31:0] word_le(input logic [31:0] bytes);
    return {bytes[7:0], bytes[15:8], bytes[23:16], bytes[31:24]};
  endfunction

  function automatic logic [127:0] byte_mask(input logic [4:0] bytes);
    logic [127:0] mask;
    for (int index = 0; index < 16; index++) begin
      mask[127-8*index-:8] = (5'(index) < bytes) ? 8'hff : 8'h00;
    end
    return mask;
  endfunction

  // Splits a 130-bit value into limbs
  function automatic poly_block_t to_limbs(input logic [129:0] value);
    poly_block_t limbs;
    for (int index = 0; index < LIMBS; index++) begin
      limbs[index] = value[LIMB_W*index+:LIMB_W];
    end
    return limbs;
  endfunction

  function automatic poly_value_t widen(input poly_block_t limbs);
    poly_value_t wide;
    for (int index = 0; index < LIMBS; index++) begin
      wide[index] = {1'b0, limbs[index]};
    end
    return wide;
  endfunction

endpackage
