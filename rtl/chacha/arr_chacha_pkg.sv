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

  typedef struct packed {
    logic                     tag_beat;
    logic                     last;
    logic [4:0]               bytes;
    logic [127:0]             data;
    logic                     icv_match;
    logic [LANE_PACKET_W-1:0] packet;
  } chacha_lane_out_t;

endpackage
