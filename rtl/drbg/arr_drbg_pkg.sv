// CTR_DRBG sizes, health-test defaults and the core's request format
package arr_drbg_pkg;

  // Entropy source model: 1 bit of min-entropy per 8-bit sample
  localparam int unsigned INSTANTIATE_SAMPLES = 384;
  localparam int unsigned RESEED_SAMPLES = 256;
  localparam int unsigned STARTUP_SAMPLES = 1024;
  localparam int unsigned SAMPLE_COUNT_W = 11;

  // Health-test cutoffs for alpha = 2^-20 at 1 bit per sample. The defaults are the reset
  // values of the DRBG registers, which live in the host unit.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RCT_CUTOFF_W = 8;
  localparam int unsigned APT_CUTOFF_W = 10;
  localparam int unsigned APT_WINDOW = 512;
  localparam logic [RCT_CUTOFF_W-1:0] RCT_CUTOFF_DEFAULT = 8'd21;
  localparam logic [APT_CUTOFF_W-1:0] APT_CUTOFF_DEFAULT = 10'd311;
  /* verilator lint_on UNUSEDPARAM */

  // Generate limits
  localparam int unsigned RESEED_INTERVAL_W = 32;
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [RESEED_INTERVAL_W-1:0] RESEED_INTERVAL_DEFAULT = 32'd1024;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned JOB_BYTES_MAX = 65536;
  localparam int unsigned CHUNK_BLOCKS = 64;
  localparam int unsigned BLOCK_COUNT_W = 13;

  // Random port buffer
  localparam int unsigned RAND_DEPTH = 16;
  localparam int unsigned RAND_REFILL_BLOCKS = 8;

  // Personalization string or additional input, 0 or 32 bytes
  localparam int unsigned EXTRA_BYTES = 32;

  // Block_Cipher_df key 00 01 02 ... 1F and the 384-bit seed length
  localparam logic [255:0] DF_KEY = 256'h000102030405060708090a0b0c0d0e0f_101112131415161718191a1b1c1d1e1f;
  localparam logic [31:0] SEED_BYTES = 32'd48;

  typedef enum logic [1:0] {
    DRBG_CMD_INSTANTIATE   = 2'd0,
    DRBG_CMD_RESEED        = 2'd1,
    DRBG_CMD_UNINSTANTIATE = 2'd2
  } drbg_cmd_e;

  // Core operations
  typedef enum logic [1:0] {
    CORE_INSTANTIATE = 2'd0,
    CORE_RESEED      = 2'd1,
    CORE_GENERATE    = 2'd2
  } core_op_e;

  typedef struct packed {
    core_op_e                 op;
    logic                     extra;
    logic [BLOCK_COUNT_W-1:0] blocks;
  } core_req_t;

endpackage
