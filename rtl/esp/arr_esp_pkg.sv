// Records passed between the stages of the ESP engine
package arr_esp_pkg;

  import arr_pkg::*;

  // Header fetch and output frame sizes in bytes
  localparam int unsigned FETCH_BYTES = HDR_FETCH_BYTES;
  localparam int unsigned FETCH_BEATS = FETCH_BYTES / BEAT_BYTES;
  localparam int unsigned FETCH_OUT_BYTES = 64;
  localparam int unsigned FRAME_BYTES = 96;
  localparam int unsigned IP_MAX_BYTES = 60;
  localparam int unsigned ESP_HDR_IV_BYTES = 16;
  localparam int unsigned ICV_BYTES = 16;
  localparam int unsigned MIN_CIPHERTEXT = 4;
  localparam int unsigned ESP_HDR_BYTES = 8;
  localparam int unsigned HMAC_ICV_MIN = 12;
  localparam int unsigned FRAME_LEN_W = 7;
  localparam int unsigned QUEUE_BYTES_W = 24;
  localparam int unsigned WINDOW_INDEX_W = $clog2(REPLAY_WINDOW_BITS);

  // Dispatch classes. Each class has its own hit queue, credits and dispatched-job queue, so
  // a class whose lanes are busy never holds up another.
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned CLASS_W = 2;

  // Framer pairs: one per AES lane, the ChaCha20-Poly1305 lane on the LANE2 stream, and the
  // HMAC framer on the LANE3 stream
  localparam int unsigned NUM_FRAMERS = NUM_LANES + 2;
  localparam int unsigned FRAMER_CHACHA = NUM_LANES;
  localparam int unsigned FRAMER_HMAC = NUM_LANES + 1;

  typedef enum logic [CLASS_W-1:0] {
    CLASS_GCM    = CLASS_W'(0),
    CLASS_CHACHA = CLASS_W'(1),
    CLASS_HMAC   = CLASS_W'(2)
  } esp_class_e;

  function automatic bit cipher_hmac(input cipher_e cipher);
    return (cipher == CIPHER_NULL) || (cipher == CIPHER_AES_CTR) || (cipher == CIPHER_AES_CBC);
  endfunction

  // Ciphers of no enabled class are queued as GCM, and dispatch refuses them
  function automatic esp_class_e cipher_class(input cipher_e cipher, input bit chacha_en);
    if (chacha_en && cipher == CIPHER_CHACHA) begin
      return CLASS_CHACHA;
    end
    if (cipher_hmac(cipher)) begin
      return CLASS_HMAC;
    end
    return CLASS_GCM;
  endfunction

  function automatic bit cipher_supported(input cipher_e cipher, input bit chacha_en);
    return (cipher == CIPHER_AES_GCM) || (chacha_en && cipher == CIPHER_CHACHA) ||
        cipher_hmac(cipher);
  endfunction


  function automatic bit auth_valid(input auth_e auth);
    return (auth == AUTH_SHA1_96) || (auth == AUTH_SHA256_128) || (auth == AUTH_SHA384_192) ||
        (auth == AUTH_SHA512_256);
  endfunction

  // Hash contexts of the cluster, one bit each in its room vector
  localparam int unsigned CONTEXTS = arr_hash_pkg::NUM_CONTEXTS;

  // Truncated ICV of each HMAC (RFC 2404, RFC 4868)
  localparam int unsigned HMAC_ICV_MAX = 32;

  function automatic logic [5:0] auth_icv_bytes(input auth_e auth);
    unique case (auth)
      AUTH_SHA1_96:    return 6'd12;
      AUTH_SHA256_128: return 6'd16;
      AUTH_SHA384_192: return 6'd24;
      default:         return 6'd32;
    endcase
  endfunction

  // NULL carries no IV, CTR the 8-byte sequence number (RFC 3686) and CBC a whole block
  function automatic logic [4:0] cipher_iv_bytes(input cipher_e cipher);
    unique case (cipher)
      CIPHER_NULL:    return 5'd0;
      CIPHER_AES_CBC: return 5'd16;
      default:        return 5'd8;
    endcase
  endfunction

  // Setup block of an HMAC packet, sent in the data field of its J0 block
  typedef struct packed {
    logic [SA_ENTRY_W-1:0]              entry;
    auth_e                              auth;
    cipher_e                            cipher;
    logic [LEN_W-1:0]                   text_len;
    logic [128-SA_ENTRY_W-16-LEN_W-1:0] reserved;
  } hmac_setup_t;

  localparam logic [7:0] IP_PROTO_ESP = 8'd50;
  localparam logic [7:0] IP_PROTO_IPV4 = 8'd4;
  localparam logic [7:0] IP_PROTO_IPV6 = 8'd41;

  // Job after its header fetch
  typedef struct packed {
    sa_hit_t                  hit;
    esp_job_t                 params;
    logic [FETCH_BYTES*8-1:0] header;
    logic                     bus_error;
  } esp_fetched_t;

  // Job after the header parse, or a commit request from a lane
  typedef struct packed {
    logic                      commit;
    sa_hit_t                   hit;
    logic [RING_W-1:0]         ring;
    logic [ADDR_W-1:0]         src_addr;
    logic [SG_COUNT_W-1:0]     src_sg_count;
    logic [ADDR_W-1:0]         dst_addr;
    logic [SG_COUNT_W-1:0]     dst_sg_count;
    logic [LEN_W-1:0]          src_len;
    logic [LEN_W-1:0]          dst_len;
    logic [IP_MAX_BYTES*8-1:0] ip_header;
    logic                      ipv6;
    logic [FRAME_LEN_W-1:0]    ip_len;
    logic [7:0]                protocol;
    logic [31:0]               spi;
    logic [31:0]               seq_lo;
    logic [127:0]              iv;
    logic                      iv_drbg;
    logic                      bus_error;
    logic                      tunnel_bad;
    logic                      transport_bad;
    logic                      fit_tunnel4;
    logic                      fit_tunnel6;
    logic                      fit_transport;
    logic [LEN_W-1:0]          out_len_tunnel4;
    logic [LEN_W-1:0]          out_len_tunnel6;
    logic [LEN_W-1:0]          out_len_transport;
    logic [LEN_W-1:0]          body_len_transport;
    logic [LEN_W-1:0]          cipher_len;
    status_e                   commit_status;
    logic [31:0]               commit_out_len;
    logic [31:0]               commit_seq_high;
  } esp_parsed_t;

  // Job leaving dispatch, to a lane or straight to completion
  typedef struct packed {
    logic                     commit;
    sa_hit_t                  hit;
    logic [RING_W-1:0]        ring;
    status_e                  status;
    logic                     soft_lifetime;
    logic                     tunnel;
    logic                     esn;
    key_size_e                key_size;
    auth_e                    auth;
    logic [31:0]              spi;
    logic [31:0]              salt;
    logic [63:0]              seq;
    logic [127:0]             iv;
    logic                     iv_drbg;
    logic [ADDR_W-1:0]        src_addr;
    logic [SG_COUNT_W-1:0]    src_sg_count;
    logic [ADDR_W-1:0]        dst_addr;
    logic [SG_COUNT_W-1:0]    dst_sg_count;
    logic [LEN_W-1:0]         src_len;
    logic [LEN_W-1:0]         read_offset;
    logic [LEN_W-1:0]         read_len;
    logic [LEN_W-1:0]         payload_len;
    logic [LEN_W-1:0]         text_len;
    logic [3:0]               pad_len;
    logic [7:0]               next_header;
    logic [LEN_W-1:0]         out_len;
    logic                     ipv6;
    logic [FRAME_LEN_W-1:0]   ip_len;
    logic [FRAME_LEN_W-1:0]   frame_len;
    logic [FRAME_BYTES*8-1:0] frame;
  } esp_dispatched_t;

  // Lane result of one job
  typedef struct packed {
    sa_hit_t           hit;
    logic [RING_W-1:0] ring;
    status_e           status;
    logic              soft_lifetime;
    logic [31:0]       out_len;
    logic [31:0]       info;
    logic [31:0]       seq_high;
    logic [LEN_W-1:0]  src_len;
  } esp_lane_done_t;

  // Inbound job entering the per-SA commit order, in dispatch order
  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [SA_ENTRY_W-1:0] entry;
  } esp_commit_link_t;

  // Reverse the byte order of a 16-byte block
  function automatic logic [127:0] swap_block(input logic [127:0] block);
    logic [127:0] swapped;
    for (int index = 0; index < 16; index++) begin
      swapped[8*index+:8] = block[8*(15-index)+:8];
    end
    return swapped;
  endfunction

  function automatic logic [31:0] swap_word(input logic [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

endpackage
