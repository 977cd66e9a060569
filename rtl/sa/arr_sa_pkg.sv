// SA cache internal types
package arr_sa_pkg;
  import arr_pkg::*;

  localparam int unsigned MISS_ENTRIES = 8;
  localparam int unsigned MISS_W = 3;
  localparam int unsigned PARK_DEPTH = 8;
  localparam int unsigned VICTIM_ENTRIES = 8;
  localparam int unsigned VICTIM_W = 3;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned CIPHER_CODE_W = 3;
  localparam int unsigned WINDOW_BEATS = 4;
  localparam int unsigned WRITEBACK_BEATS = 5;
  localparam int unsigned WINDOW_ADDR_W = SA_ENTRY_W + 2;
  localparam int unsigned POISON_WORDS = 1024;
  localparam int unsigned POISON_WORD_W = 64;
  localparam int unsigned POISON_WORD_ADDR_W = $clog2(POISON_WORDS);

  // Table record bytes written by sa_add, up to the end of the sealed blob
  localparam int unsigned TABLE_BYTES_AEAD = 344;
  localparam int unsigned TABLE_BYTES_HMAC = 472;

  // A fill reads the record in whole beats up to the end of an AEAD blob (beats 0 to
  // 10), and an HMAC SA's beats 11 to 14 in a second read. sa_add reads up to the end of
  // the longest wrapped blob.
  localparam int unsigned FILL_TAIL_OFFSET = 352;
  localparam int unsigned FILL_READ_BYTES = FILL_TAIL_OFFSET;
  localparam int unsigned FILL_TAIL_BYTES = TABLE_BYTES_HMAC - FILL_TAIL_OFFSET;
  localparam int unsigned STAGED_READ_BYTES = 400;

  // Key material in the key engine: up to ten AES blocks behind the 16-byte synthetic IV
  localparam int unsigned KEY_TEXT_BLOCKS = 10;
  localparam int unsigned KEY_TEXT_W = 128 * KEY_TEXT_BLOCKS;
  localparam int unsigned KEY_BLOB_W = 128 + KEY_TEXT_W;

  // Key material lengths per auth algorithm (interface specification, SA records)
  function automatic logic [6:0] staged_bytes(input auth_e auth);
    unique case (auth)
      AUTH_SHA1_96:    return 7'd52;
      AUTH_SHA256_128: return 7'd64;
      AUTH_SHA384_192: return 7'd80;
      AUTH_SHA512_256: return 7'd96;
      default:         return 7'd32;
    endcase
  endfunction

  // 64-bit semiblocks of the padded staged material
  function automatic logic [3:0] staged_semiblocks(input auth_e auth);
    return 4'((staged_bytes(auth) + 7'd7) >> 3);
  endfunction

  function automatic logic [3:0] sealed_blocks(input auth_e auth);
    unique case (auth)
      AUTH_SHA1_96, AUTH_SHA256_128: return 4'd6;
      AUTH_SHA384_192, AUTH_SHA512_256: return 4'd10;
      default: return 4'd2;
    endcase
  endfunction

  function automatic logic [15:0] wrapped_blob_bytes(input auth_e auth);
    return 16'(8 * staged_semiblocks(auth)) + 16'd8;
  endfunction

  function automatic logic [15:0] sealed_blob_bytes(input auth_e auth);
    return 16'(16 * sealed_blocks(auth)) + 16'd16;
  endfunction

  // PKA key unwrap: wrapped words in, plaintext words out, byte 0 of each word in bits 7:0
  localparam int unsigned UNWRAP_WORD_W = 64;
  localparam int unsigned UNWRAP_DEPTH = 512;
  localparam int unsigned UNWRAP_INDEX_W = $clog2(UNWRAP_DEPTH);
  localparam logic [31:0] KWP_ICV = 32'ha659_59a6;

  typedef struct packed {
    logic [UNWRAP_WORD_W-1:0] data;
    logic                     last;
  } unwrap_in_t;

  typedef struct packed {
    logic [UNWRAP_WORD_W-1:0] data;
    logic                     last;
    logic                     fail;
  } unwrap_out_t;

  typedef struct packed {
    logic                valid;
    logic [SA_IDX_W-1:0] sa_index;
  } sa_tag_t;

  typedef enum logic [1:0] {
    WRITE_MARK,
    WRITE_TABLE,
    WRITE_DELETE
  } table_write_e;

  typedef struct packed {
    sa_state_t           state;
    logic [SA_IDX_W-1:0] sa_index;
    logic                valid;
    logic                dirty;
  } sa_state_word_t;

  typedef struct packed {
    logic [MISS_W-1:0]     id;
    sa_op_e                op;
    logic [JOB_W-1:0]      job;
    logic [SA_IDX_W-1:0]   sa_index;
    logic [ADDR_W-1:0]     record_addr;
    logic                  has_way;
    logic [SA_ENTRY_W-1:0] entry;
    logic                  victim_valid;
    logic [SA_IDX_W-1:0]   victim_sa;
  } sa_miss_t;

  typedef struct packed {
    logic              is_replay;
    logic [MISS_W-1:0] replay_id;
    sa_req_t           req;
  } sa_lookup_req_t;

  // Hashed set: fold the index so runs and power-of-two strides spread over the sets
  function automatic logic [SA_SET_W-1:0] set_of(logic [SA_IDX_W-1:0] sa_index);
    return sa_index[7:0] ^ sa_index[15:8];
  endfunction

  // Byte order change between DMA beats (byte 0 low) and AES blocks (byte 0 high)
  function automatic logic [127:0] swap16(logic [127:0] value);
    logic [127:0] result;
    for (int i = 0; i < 16; i++) begin
      result[8*i+:8] = value[127-8*i-:8];
    end
    return result;
  endfunction

endpackage
