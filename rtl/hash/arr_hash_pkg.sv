// Hash cluster ports, internal formats and SHA constants
package arr_hash_pkg;

  // Cluster sizes
  localparam int unsigned NUM_CONTEXTS = 32;
  localparam int unsigned CONTEXT_W = 5;
  localparam int unsigned NUM_CORES = 8;
  localparam int unsigned CORE_W = 3;
  localparam int unsigned STATE_W = 512;
  localparam int unsigned LENGTH_W = 32;
  localparam int unsigned RESULT_DEPTH = 8;

  typedef enum logic [1:0] {
    HASH_SHA1   = 2'd0,
    HASH_SHA256 = 2'd1,
    HASH_SHA384 = 2'd2,
    HASH_SHA512 = 2'd3
  } hash_alg_e;

  // A state context compresses whole blocks without padding and returns the chaining value
  typedef enum logic [1:0] {
    HASH_PLAIN    = 2'd0,
    HASH_HMAC_OUT = 2'd1,
    HASH_HMAC_IN  = 2'd2,
    HASH_STATE    = 2'd3
  } hash_mode_e;

  typedef enum logic [1:0] {
    CHUNK_DATA  = 2'd0,
    CHUNK_ICV   = 2'd1,
    CHUNK_ABORT = 2'd2
  } hash_chunk_kind_e;

  // Open request. The states are chaining values in digest byte order, left-aligned.
  typedef struct packed {
    hash_mode_e         mode;
    hash_alg_e          alg;
    logic [STATE_W-1:0] inner_state;
    logic [STATE_W-1:0] outer_state;
  } hash_open_t;

  // Message bytes or expected ICV bytes for one context, first byte in the top bits
  typedef struct packed {
    logic [CONTEXT_W-1:0] context_id;
    hash_chunk_kind_e     kind;
    logic                 last;
    logic [4:0]           bytes;
    logic                 icv_half;
    logic [127:0]         data;
  } hash_chunk_t;

  typedef struct packed {
    logic [CONTEXT_W-1:0] context_id;
    logic                 icv_match;
    logic [STATE_W-1:0]   digest;
  } hash_result_t;

  // Algorithm of an SA's auth field
  function automatic hash_alg_e alg_of_auth(input arr_pkg::auth_e auth);
    unique case (auth)
      arr_pkg::AUTH_SHA1_96:    return HASH_SHA1;
      arr_pkg::AUTH_SHA256_128: return HASH_SHA256;
      arr_pkg::AUTH_SHA384_192: return HASH_SHA384;
      default:                  return HASH_SHA512;
    endcase
  endfunction

  // Internal formats. Word i of a state or block is element i, so H0 and W0 are the lowest.
  typedef logic [7:0][63:0] hash_words_t;
  typedef logic [15:0][63:0] hash_block_t;

  // What a core does with the sum at the end of a block
  typedef enum logic [1:0] {
    ROLE_DATA       = 2'd0,
    ROLE_LAST       = 2'd1,
    ROLE_INNER_LAST = 2'd2,
    ROLE_OUTER      = 2'd3
  } block_role_e;

  // Where a block's chaining value and message come from
  typedef enum logic [1:0] {
    SOURCE_TABLE    = 2'd0,
    SOURCE_CONTINUE = 2'd1,
    SOURCE_OUTER    = 2'd2
  } block_source_e;

  typedef struct packed {
    logic [CONTEXT_W-1:0] context_id;
    hash_alg_e            alg;
    hash_mode_e           mode;
    block_role_e          role;
    block_source_e        source;
  } hash_job_t;

  // A finished block's sum on its way to the chaining table or the result queue
  typedef struct packed {
    logic                 result;
    logic [CONTEXT_W-1:0] context_id;
    hash_alg_e            alg;
    hash_mode_e           mode;
    hash_words_t          words;
  } hash_out_t;

  // Next block of a context as the buffer and the padding rules give it
  typedef struct packed {
    hash_alg_e   alg;
    hash_mode_e  mode;
    logic [3:0]  head_word;
    logic [7:0]  data_bytes;
    logic        marker;
    logic        length;
    logic [39:0] bit_length;
  } hash_block_info_t;

  // One shadow fill for the loader
  typedef struct packed {
    logic [CORE_W-1:0]    core;
    logic [CONTEXT_W-1:0] context_id;
    block_source_e        source;
    hash_block_info_t     block;
  } hash_load_t;

  function automatic logic hmac_mode(input hash_mode_e mode);
    return (mode == HASH_HMAC_OUT) || (mode == HASH_HMAC_IN);
  endfunction

  function automatic logic wide(input hash_alg_e alg);
    return (alg == HASH_SHA384) || (alg == HASH_SHA512);
  endfunction

  function automatic logic [7:0] block_bytes(input hash_alg_e alg);
    return wide(alg) ? 8'd128 : 8'd64;
  endfunction

  function automatic logic [6:0] round_count(input hash_alg_e alg);
    return (alg == HASH_SHA256) ? 7'd64 : 7'd80;
  endfunction

  function automatic logic [6:0] digest_bytes(input hash_alg_e alg);
    unique case (alg)
      HASH_SHA1:   return 7'd20;
      HASH_SHA256: return 7'd32;
      HASH_SHA384: return 7'd48;
      default:     return 7'd64;
    endcase
  endfunction

  // Chaining value of a state context. SHA-384 returns all eight words.
  function automatic logic [6:0] state_bytes(input hash_alg_e alg);
    unique case (alg)
      HASH_SHA1:   return 7'd20;
      HASH_SHA256: return 7'd32;
      default:     return 7'd64;
    endcase
  endfunction

  // HMAC-SHA1-96, HMAC-SHA-256-128, HMAC-SHA-384-192, HMAC-SHA-512-256
  function automatic logic [6:0] icv_bytes(input hash_alg_e alg);
    unique case (alg)
      HASH_SHA1:   return 7'd12;
      HASH_SHA256: return 7'd16;
      HASH_SHA384: return 7'd24;
      default:     return 7'd32;
    endcase
  endfunction

  // Digest byte order to internal words and back
  function automatic hash_words_t words_of_state(input hash_alg_e alg,
                                                 input logic [STATE_W-1:0] state);
    hash_words_t words;
    for (int i = 0; i < 8; i++) begin
      words[i] = wide(alg) ? state[STATE_W-1-64*i-:64] : {32'h0, state[STATE_W-1-32*i-:32]};
    end
    return words;
  endfunction

  function automatic logic [STATE_W-1:0] state_of_words(input hash_alg_e alg,
                                                        input hash_words_t words);
    logic [STATE_W-1:0] state;
    state = '0;
    for (int i = 0; i < 8; i++) begin
      if (wide(alg)) begin
        state[STATE_W-1-64*i-:64] = words[i];
      end else begin
        state[STATE_W-1-32*i-:32] = words[i][31:0];
      end
    end
    return state;
  endfunction

  // Initial hash values
  localparam logic [STATE_W-1:0] IV_SHA1 = {
    160'h67452301_efcdab89_98badcfe_10325476_c3d2e1f0, 352'h0
  };
  localparam logic [STATE_W-1:0] IV_SHA256 = {
    256'h6a09e667_bb67ae85_3c6ef372_a54ff53a_510e527f_9b05688c_1f83d9ab_5be0cd19, 256'h0
  };
  localparam logic [STATE_W-1:0] IV_SHA384 = {
    256'hcbbb9d5dc1059ed8_629a292a367cd507_9159015a3070dd17_152fecd8f70e5939,
    256'h67332667ffc00b31_8eb44a8768581511_db0c2e0d64f98fa7_47b5481dbefa4fa4
  };
  localparam logic [STATE_W-1:0] IV_SHA512 = {
    256'h6a09e667f3bcc908_bb67ae8584caa73b_3c6ef372fe94f82b_a54ff53a5f1d36f1,
    256'h510e527fade682d1_9b05688c2b3e6c1f_1f83d9abfb41bd6b_5be0cd19137e2179
  };

  function automatic logic [STATE_W-1:0] initial_state(input hash_alg_e alg);
    unique case (alg)
      HASH_SHA1:   return IV_SHA1;
      HASH_SHA256: return IV_SHA256;
      HASH_SHA384: return IV_SHA384;
      default:     return IV_SHA512;
    endcase
  endfunction

  // SHA-512 round constants. SHA-256 uses the upper halves of the first 64.
  // verilog_format: off
  localparam logic [63:0] ROUND_K[80] = '{
      64'h428a2f98d728ae22, 64'h7137449123ef65cd, 64'hb5c0fbcfec4d3b2f, 64'he9b5dba58189dbbc,
      64'h3956c25bf348b538, 64'h59f111f1b605d019, 64'h923f82a4af194f9b, 64'hab1c5ed5da6d8118,
      64'hd807aa98a3030242, 64'h12835b0145706fbe, 64'h243185be4ee4b28c, 64'h550c7dc3d5ffb4e2,
      64'h72be5d74f27b896f, 64'h80deb1fe3b1696b1, 64'h9bdc06a725c71235, 64'hc19bf174cf692694,
      64'he49b69c19ef14ad2, 64'hefbe4786384f25e3, 64'h0fc19dc68b8cd5b5, 64'h240ca1cc77ac9c65,
      64'h2de92c6f592b0275, 64'h4a7484aa6ea6e483, 64'h5cb0a9dcbd41fbd4, 64'h76f988da831153b5,
      64'h983e5152ee66dfab, 64'ha831c66d2db43210, 64'hb00327c898fb213f, 64'hbf597fc7beef0ee4,
      64'hc6e00bf33da88fc2, 64'hd5a79147930aa725, 64'h06ca6351e003826f, 64'h142929670a0e6e70,
      64'h27b70a8546d22ffc, 64'h2e1b21385c26c926, 64'h4d2c6dfc5ac42aed, 64'h53380d139d95b3df,
      64'h650a73548baf63de, 64'h766a0abb3c77b2a8, 64'h81c2c92e47edaee6, 64'h92722c851482353b,
      64'ha2bfe8a14cf10364, 64'ha81a664bbc423001, 64'hc24b8b70d0f89791, 64'hc76c51a30654be30,
      64'hd192e819d6ef5218, 64'hd69906245565a910, 64'hf40e35855771202a, 64'h106aa07032bbd1b8,
      64'h19a4c116b8d2d0c8, 64'h1e376c085141ab53, 64'h2748774cdf8eeb99, 64'h34b0bcb5e19b48a8,
      64'h391c0cb3c5c95a63, 64'h4ed8aa4ae3418acb, 64'h5b9cca4f7763e373, 64'h682e6ff3d6b2b8a3,
      64'h748f82ee5defb2fc, 64'h78a5636f43172f60, 64'h84c87814a1f0ab72, 64'h8cc702081a6439ec,
      64'h90befffa23631e28, 64'ha4506cebde82bde9, 64'hbef9a3f7b2c67915, 64'hc67178f2e372532b,
      64'hca273eceea26619c, 64'hd186b8c721c0c207, 64'heada7dd6cde0eb1e, 64'hf57d4f7fee6ed178,
      64'h06f067aa72176fba, 64'h0a637dc5a2c898a6, 64'h113f9804bef90dae, 64'h1b710b35131c471b,
      64'h28db77f523047d84, 64'h32caab7b40c72493, 64'h3c9ebe0a15c9bebc, 64'h431d67c49c100d4c,
      64'h4cc5d4becb3e42b6, 64'h597f299cfc657e2a, 64'h5fcb6fab3ad6faec, 64'h6c44198c4a475817
  };
  // verilog_format: on

  localparam logic [31:0] SHA1_K[4] = '{32'h5a827999, 32'h6ed9eba1, 32'h8f1bbcdc, 32'hca62c1d6};

  // The table is read through its two halves, so synthesis builds two 2,560-bit ROMs, both
  // under the flow's memory limit, in place of one of 5,120 bits
  typedef logic [31:0] round_half_t[80];

  function automatic round_half_t round_k_half(input bit upper);
    round_half_t half;
    for (int i = 0; i < 80; i++) begin
      half[i] = upper ? ROUND_K[i][63:32] : ROUND_K[i][31:0];
    end
    return half;
  endfunction

  localparam round_half_t ROUND_K_HIGH = round_k_half(1'b1);
  localparam round_half_t ROUND_K_LOW = round_k_half(1'b0);

  // Constant of round t, right-aligned for the 32-bit algorithms
  function automatic logic [63:0] round_constant(input hash_alg_e alg, input logic [6:0] t);
    logic [63:0] k;
    logic [ 6:0] index;
    index = (t < 7'd80) ? t : 7'd0;
    k = {ROUND_K_HIGH[index], ROUND_K_LOW[index]};
    unique case (alg)
      HASH_SHA1: begin
        if (t < 7'd20) return {32'h0, SHA1_K[0]};
        else if (t < 7'd40) return {32'h0, SHA1_K[1]};
        else if (t < 7'd60) return {32'h0, SHA1_K[2]};
        else return {32'h0, SHA1_K[3]};
      end
      HASH_SHA256: return {32'h0, k[63:32]};
      default: return k;
    endcase
  endfunction

endpackage
