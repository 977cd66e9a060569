// Shared widths, layouts and stream formats of the block
package arr_pkg;

  // Block sizes
  localparam int unsigned NUM_RINGS_MAX = 64;
  localparam int unsigned RING_W = 6;
  localparam int unsigned NUM_JOBS_MAX = 256;
  localparam int unsigned JOB_W = 8;
  localparam int unsigned RING_OWNED_SLOTS = 2;
  localparam int unsigned INFLIGHT_LIMIT_DEFAULT = 32;
  localparam int unsigned IRQ_COUNT_DEFAULT = 32;
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned LANE_W = 1;

  localparam int unsigned NUM_SA = 65536;
  localparam int unsigned SA_IDX_W = 16;
  localparam int unsigned SA_ENTRIES = 1024;
  localparam int unsigned SA_ENTRY_W = 10;
  localparam int unsigned SA_WAYS = 4;
  localparam int unsigned SA_SETS = 256;
  localparam int unsigned SA_SET_W = 8;
  localparam int unsigned SA_PORT_LATENCY = 3;

  // Bus widths
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_COUNT_W = 6;

  // Job lengths
  localparam int unsigned LEN_W = 17;
  localparam int unsigned MAX_SRC_LEN = 65535;
  localparam int unsigned SG_MAX = 16;
  localparam int unsigned SG_COUNT_W = 5;
  localparam int unsigned DMA_CONTEXT_W = 5;

  // Memory layouts in bytes
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CQ_RECORD_BYTES = 16;
  localparam int unsigned SG_ENTRY_BYTES = 16;
  localparam int unsigned SA_RECORD_BYTES = 512;
  localparam int unsigned SA_STATE_OFFSET = 64;
  localparam int unsigned SA_STATE_BYTES = 160;
  localparam int unsigned SA_WINDOW_OFFSET = 96;
  localparam int unsigned SA_TEMPLATE_OFFSET = 224;
  localparam int unsigned SA_BLOB_OFFSET = 288;
  localparam int unsigned SA_BLOB_DATA_OFFSET = 296;
  localparam int unsigned SA_BLOB_DATA_MAX = 216;
  localparam int unsigned KEY_MATERIAL_BYTES = 32;
  localparam int unsigned WRAPPED_BLOB_BYTES = 40;
  localparam int unsigned SEALED_BLOB_BYTES = 48;
  localparam int unsigned REPLAY_WINDOW_BITS = 1024;
  localparam int unsigned HDR_FETCH_BYTES = 96;

  // Register map: global block
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SA_BASE_LO = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_SA_BASE_HI = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_KEY_CMD = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_KEY_STATUS = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_INFO = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_LO = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_HI = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_IRQ_ADDR_LO = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_IRQ_ADDR_HI = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_IRQ_DATA = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] REG_SA_IRQ_ADDR_LO = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_SA_IRQ_ADDR_HI = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_SA_IRQ_DATA = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH = 16'h004C;

  // Register map: error manager window
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_WINDOW_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_WINDOW_END = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS_COUNT = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_INJECT = 16'h0140;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CFG = 16'h0144;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CORRECTED = 16'h0148;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_UNCORRECTABLE = 16'h014C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LAST = 16'h0150;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_PASSES = 16'h0154;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_DMA = 16'h0160;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_TIMEOUTS = 16'h0164;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_ENGINE_BASE = 16'h0168;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_ENGINE_TIMEOUTS = 16'h017C;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_HELD = 16'h0180;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HALTED_LO = 16'h0184;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HALTED_HI = 16'h0188;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_LOST_LO = 16'h018C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_LOST_HI = 16'h0190;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HALTS = 16'h0194;

  localparam logic [AXIL_DATA_W-1:0] BLOCK_ID = 32'h4152_5243;

  // REG_CTRL bits
  localparam int unsigned CTRL_SOFT_RESET = 0;

  // REG_STATUS bits
  localparam int unsigned STATUS_SOFT_RESET_BUSY = 0;
  localparam int unsigned STATUS_FATAL = 1;

  // REG_KEY_CMD bits (write one to start)
  localparam int unsigned KEY_CMD_LOAD = 0;
  localparam int unsigned KEY_CMD_ZEROIZE = 1;

  // REG_KEY_STATUS bits
  localparam int unsigned KEY_STATUS_LOADED = 0;
  localparam int unsigned KEY_STATUS_ZEROIZE_BUSY = 1;

  // Register map: per ring, at RING_REG_BASE + ring * RING_REG_STRIDE
  localparam logic [AXIL_ADDR_W-1:0] RING_REG_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] RING_REG_STRIDE = 16'h0080;
  localparam logic [6:0] RING_BASE_LO = 7'h00;
  localparam logic [6:0] RING_BASE_HI = 7'h04;
  localparam logic [6:0] RING_SIZE = 7'h08;
  localparam logic [6:0] RING_HEAD = 7'h0C;
  localparam logic [6:0] RING_TAIL = 7'h10;
  localparam logic [6:0] RING_CQ_BASE_LO = 7'h14;
  localparam logic [6:0] RING_CQ_BASE_HI = 7'h18;
  localparam logic [6:0] RING_CQ_SIZE = 7'h1C;
  localparam logic [6:0] RING_CQ_HEAD = 7'h20;
  localparam logic [6:0] RING_CQ_TAIL = 7'h24;
  localparam logic [6:0] RING_CMD = 7'h28;
  localparam logic [6:0] RING_STATUS = 7'h2C;
  localparam logic [6:0] RING_CFG = 7'h30;
  localparam logic [6:0] RING_IRQ_ADDR_LO = 7'h34;
  localparam logic [6:0] RING_IRQ_ADDR_HI = 7'h38;
  localparam logic [6:0] RING_IRQ_DATA = 7'h3C;
  localparam logic [6:0] RING_IRQ_CFG = 7'h40;
  localparam logic [6:0] RING_IRQ_TIMER = 7'h44;
  localparam logic [6:0] RING_ERROR = 7'h48;

  // RING_CMD bits
  localparam int unsigned RING_CMD_START = 0;
  localparam int unsigned RING_CMD_STOP = 1;
  localparam int unsigned RING_CMD_RESET = 2;

  // RING_STATUS bits
  localparam int unsigned RING_STATUS_STARTED = 0;
  localparam int unsigned RING_STATUS_RESET_BUSY = 1;
  localparam int unsigned RING_STATUS_HALTED = 2;
  localparam int unsigned RING_STATUS_INFLIGHT_LSB = 16;

  // Descriptor opcodes
  typedef enum logic [7:0] {
    OP_ESP_OUT   = 8'h01,
    OP_ESP_IN    = 8'h02,
    OP_SA_ADD    = 8'h10,
    OP_SA_DELETE = 8'h11,
    OP_SA_FLUSH  = 8'h12,
    OP_PK_RSA    = 8'h20,
    OP_PK_ECDSA  = 8'h21,
    OP_PK_ECDH   = 8'h22,
    OP_DRBG      = 8'h30
  } opcode_e;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_SUCCESS         = 8'd0,
    ST_ICV_MISMATCH    = 8'd1,
    ST_REPLAY_REJECT   = 8'd2,
    ST_BAD_PADDING     = 8'd3,
    ST_SEQ_EXHAUSTED   = 8'd4,
    ST_LIFETIME_EXPIRED = 8'd5,
    ST_KEY_UNWRAP_FAIL = 8'd6,
    ST_BUS_ERROR       = 8'd7,
    ST_MALFORMED       = 8'd8,
    ST_TIMEOUT         = 8'd9,
    ST_UNCORRECTABLE   = 8'd10,
    ST_FAULT_CHECK     = 8'd11
  } status_e;

  // Descriptor flag bits (byte 1)
  localparam int unsigned DESC_FLAG_IV_DRBG = 0;
  localparam int unsigned DESC_FLAG_FLUSH_ALL = 1;

  // Descriptor, little-endian: the first declared field is the highest byte
  typedef struct packed {
    logic [63:0]  reserved_56;
    logic [127:0] iv;
    logic [15:0]  reserved_38;
    logic [7:0]   dst_sg_count;
    logic [7:0]   src_sg_count;
    logic [31:0]  dst_len;
    logic [63:0]  dst_addr;
    logic [63:0]  src_addr;
    logic [31:0]  src_len;
    logic [31:0]  sa_index;
  } desc_esp_t;

  typedef struct packed {
    logic [319:0] reserved_24;
    logic [63:0]  record_addr;
    logic [31:0]  reserved_12;
    logic [31:0]  sa_index;
  } desc_sa_t;

  typedef struct packed {
    logic [191:0] reserved_40;
    logic [63:0]  dst_addr;
    logic [63:0]  src_addr;
    logic [63:0]  key_addr;
    logic [31:0]  reserved_12;
    logic [15:0]  size_bits;
    logic [7:0]   curve;
    logic [7:0]   operation;
  } desc_pk_t;

  typedef struct packed {
    logic [319:0] reserved_24;
    logic [63:0]  dst_addr;
    logic [31:0]  reserved_12;
    logic [31:0]  byte_count;
  } desc_drbg_t;

  typedef struct packed {
    logic [447:0] body;
    logic [31:0]  cookie;
    logic [15:0]  reserved_2;
    logic [7:0]   flags;
    logic [7:0]   opcode;
  } desc_t;

  // Scatter-gather entry
  typedef struct packed {
    logic [31:0] reserved_12;
    logic [31:0] length;
    logic [63:0] addr;
  } sg_entry_t;

  // Completion record flag bits (byte 7)
  localparam int unsigned CQ_FLAG_PHASE = 0;
  localparam int unsigned CQ_FLAG_SOFT_LIFETIME = 1;

  typedef struct packed {
    logic [31:0] info;
    logic [31:0] out_len;
    logic [7:0]  flags;
    logic [7:0]  status;
    logic [15:0] desc_index;
    logic [31:0] cookie;
  } cq_record_t;

  // SA algorithms
  typedef enum logic [7:0] {
    CIPHER_NULL    = 8'd0,
    CIPHER_AES_GCM = 8'd1,
    CIPHER_AES_CBC = 8'd2,
    CIPHER_AES_CTR = 8'd3,
    CIPHER_CHACHA  = 8'd4
  } cipher_e;

  typedef enum logic [7:0] {
    AUTH_NONE       = 8'd0,
    AUTH_SHA1_96    = 8'd1,
    AUTH_SHA256_128 = 8'd2,
    AUTH_SHA384_192 = 8'd3,
    AUTH_SHA512_256 = 8'd4
  } auth_e;

  typedef enum logic [1:0] {
    KEY_128 = 2'd0,
    KEY_192 = 2'd1,
    KEY_256 = 2'd2
  } key_size_e;

  // SA record control flags (bytes 0-1)
  localparam int unsigned SA_FLAG_VALID = 0;
  localparam int unsigned SA_FLAG_INBOUND = 1;
  localparam int unsigned SA_FLAG_TUNNEL = 2;
  localparam int unsigned SA_FLAG_ESN = 3;
  localparam int unsigned SA_FLAG_REPLAY = 4;
  localparam int unsigned SA_FLAG_OUTER_IPV6 = 5;

  // SA record state flags (bytes 88-91)
  localparam int unsigned SA_STATE_OPEN = 0;
  localparam int unsigned SA_STATE_POISONED = 1;
  localparam int unsigned SA_STATE_SOFT_FIRED = 2;

  // Key blob formats (bytes 290-291)
  localparam logic [15:0] BLOB_WRAPPED = 16'd1;
  localparam logic [15:0] BLOB_SEALED = 16'd2;

  // SA record beat 0: control
  typedef struct packed {
    logic [95:0] reserved_20;
    logic [31:0] sa_index;
    logic [31:0] salt;
    logic [31:0] spi;
    logic [23:0] reserved_5;
    logic [7:0]  key_size;
    logic [7:0]  auth;
    logic [7:0]  cipher;
    logic [15:0] flags;
  } sa_rec_control_t;

  // SA record beat 1: lifetimes
  typedef struct packed {
    logic [63:0] hard_packets;
    logic [63:0] soft_packets;
    logic [63:0] hard_bytes;
    logic [63:0] soft_bytes;
  } sa_rec_lifetime_t;

  // SA record beat 2: mutable state
  typedef struct packed {
    logic [31:0] sa_index;
    logic [31:0] state_flags;
    logic [63:0] packets;
    logic [63:0] bytes;
    logic [63:0] seq;
  } sa_rec_state_t;

  // SA record beat 9: key blob header and first blob bytes
  typedef struct packed {
    logic [191:0] data_head;
    logic [31:0]  reserved_292;
    logic [15:0]  format;
    logic [15:0]  length;
  } sa_rec_blob_head_t;

  // Cached SA view
  typedef struct packed {
    logic        inbound;
    logic        tunnel;
    logic        esn;
    logic        replay_enable;
    logic        outer_ipv6;
    cipher_e     cipher;
    auth_e       auth;
    key_size_e   key_size;
    logic [31:0] spi;
    logic [31:0] salt;
    logic [63:0] soft_bytes;
    logic [63:0] hard_bytes;
    logic [63:0] soft_packets;
    logic [63:0] hard_packets;
    logic [511:0] tunnel_template;
  } sa_params_t;

  typedef struct packed {
    logic [63:0] seq;
    logic [63:0] bytes;
    logic [63:0] packets;
    logic        soft_fired;
  } sa_state_t;

  // Inbound replay bitmap, bit k for the numbers equal to k modulo 1,024
  typedef logic [REPLAY_WINDOW_BITS-1:0] sa_window_t;

  // AES vectors use FIPS-197 order: the first byte sits in the top bits
  typedef struct packed {
    logic [255:0] cipher_key;
    logic [255:0] decrypt_key;
    logic [127:0] hash_h1;
    logic [127:0] hash_h2;
    logic [127:0] hash_h3;
    logic [127:0] hash_h4;
  } sa_keys_t;

  // HMAC chaining values after the key block XOR ipad and XOR opad, in digest byte order and
  // left-aligned (SHA-1 and SHA-256 states fill the top 160 or 256 bits)
  localparam int unsigned AUTH_STATE_W = 512;

  typedef struct packed {
    logic [AUTH_STATE_W-1:0] inner_state;
    logic [AUTH_STATE_W-1:0] outer_state;
  } sa_auth_t;

  // Unit events
  typedef enum logic [3:0] {
    UNIT_HOST  = 4'd0,
    UNIT_SCHED = 4'd1,
    UNIT_DMA   = 4'd2,
    UNIT_SA    = 4'd3,
    UNIT_ESP   = 4'd4,
    UNIT_LANE  = 4'd5,
    UNIT_CHACHA = 4'd6,
    UNIT_HASH  = 4'd7,
    UNIT_PKA   = 4'd8,
    UNIT_DRBG  = 4'd9,
    UNIT_ERR   = 4'd10
  } unit_e;

  typedef struct packed {
    unit_e             unit;
    status_e           code;
    logic [RING_W-1:0] ring;
    logic [JOB_W-1:0]  job;
    logic [ADDR_W-1:0] addr;
  } err_event_t;

  localparam int unsigned NUM_ERR_SRC = 6;
  localparam int unsigned ERR_SRC_SCHED = 0;
  localparam int unsigned ERR_SRC_DMA = 1;
  localparam int unsigned ERR_SRC_SA = 2;
  localparam int unsigned ERR_SRC_ESP = 3;
  localparam int unsigned ERR_SRC_ERR = 4;
  localparam int unsigned ERR_SRC_DRBG = 5;

  // Host to scheduler: one fetched descriptor; a failed fetch still delivers its place
  typedef struct packed {
    logic              fetch_error;
    desc_t             desc;
    logic [RING_W-1:0] ring;
    logic [15:0]       desc_index;
    logic [ADDR_W-1:0] cq_addr;
    logic              cq_phase;
  } fetch_desc_t;

  // Scheduler to host: records retired for one ring
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [2:0]        count;
    logic              cq_error;
    logic              dropped;
  } retire_t;

  // Scheduler to SA cache: ordered lookup stream
  typedef enum logic [2:0] {
    SA_OP_ESP_OUT   = 3'd0,
    SA_OP_ESP_IN    = 3'd1,
    SA_OP_ADD       = 3'd2,
    SA_OP_DELETE    = 3'd3,
    SA_OP_FLUSH     = 3'd4,
    SA_OP_FLUSH_ALL = 3'd5
  } sa_op_e;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    sa_op_e              op;
    logic [SA_IDX_W-1:0] sa_index;
    logic [ADDR_W-1:0]   record_addr;
  } sa_req_t;

  // SA cache to ESP: a pinned hit
  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic                  inbound;
    logic [SA_IDX_W-1:0]   sa_index;
    logic [SA_ENTRY_W-1:0] entry;
    cipher_e               cipher;
  } sa_hit_t;

  // Scheduler to ESP: job parameters, written once per ESP job
  typedef struct packed {
    logic [ADDR_W-1:0]     src_addr;
    logic [LEN_W-1:0]      src_len;
    logic [SG_COUNT_W-1:0] src_sg_count;
    logic [ADDR_W-1:0]     dst_addr;
    logic [LEN_W-1:0]      dst_len;
    logic [SG_COUNT_W-1:0] dst_sg_count;
    logic [127:0]          iv;
    logic                  iv_drbg;
    logic [RING_W-1:0]     ring;
  } esp_job_t;

  // Scheduler to PKA: one public-key job, taken with valid/ready in dispatch order. The
  // operation byte is the opcode's class in bits 7:6 and the descriptor's operation below.
  localparam logic [1:0] PKA_CLASS_RSA = 2'd0;
  localparam logic [1:0] PKA_CLASS_ECDSA = 2'd1;
  localparam logic [1:0] PKA_CLASS_ECDH = 2'd2;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [RING_W-1:0] ring;
    logic [7:0]        operation;
    logic [7:0]        curve;
    logic [15:0]       size_bits;
    logic [ADDR_W-1:0] key_addr;
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;
  } pka_job_t;

  // Scheduler to DRBG: one random-bytes job, taken with valid/ready in dispatch order
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [RING_W-1:0] ring;
    logic [LEN_W-1:0]  byte_count;
    logic [ADDR_W-1:0] dst_addr;
  } drbg_job_t;

  // DRBG random port: 128 bits a transfer. A word with fault set carries no randomness,
  // and its consumer completes the job that asked for it with fault-check failure.
  typedef struct packed {
    logic [127:0] data;
    logic         fault;
  } rand_word_t;

  // Any engine to scheduler: job result
  typedef struct packed {
    logic [JOB_W-1:0] job;
    status_e          status;
    logic             soft_lifetime;
    logic [31:0]      out_len;
    logic [31:0]      info;
  } job_done_t;

  localparam int unsigned NUM_DONE_SRC = 4;
  localparam int unsigned DONE_SRC_SA = 0;
  localparam int unsigned DONE_SRC_ESP = 1;
  localparam int unsigned DONE_SRC_PKA = 2;
  localparam int unsigned DONE_SRC_DRBG = 3;

  // DMA streams, one AXI ID each
  typedef enum logic [3:0] {
    STREAM_DESC  = 4'd0,
    STREAM_HDR   = 4'd1,
    STREAM_SA    = 4'd2,
    STREAM_LANE0 = 4'd3,
    STREAM_LANE1 = 4'd4,
    STREAM_LANE2 = 4'd5,
    STREAM_PKA   = 4'd6,
    STREAM_CQ    = 4'd7,
    STREAM_MSG   = 4'd8,
    STREAM_DRBG  = 4'd9,
    STREAM_LANE3 = 4'd10,
    STREAM_MARK  = 4'd11
  } stream_e;

  localparam int unsigned NUM_STREAMS = 12;

  // DMA command: a byte range of a flat buffer or of an SG list
  typedef struct packed {
    logic [JOB_W-1:0]         job;
    logic [DMA_CONTEXT_W-1:0] slot;
    logic [SG_COUNT_W-1:0]    sg_count;
    logic [ADDR_W-1:0]        addr;
    logic [LEN_W-1:0]         offset;
    logic [LEN_W-1:0]         length;
  } dma_cmd_t;

  // DMA read data: dense bytes from byte 0
  typedef struct packed {
    logic [AXI_DATA_W-1:0]    data;
    logic [BEAT_COUNT_W-1:0]  bytes;
    logic                     last;
    logic                     error;
    logic [JOB_W-1:0]         job;
    logic [DMA_CONTEXT_W-1:0] slot;
  } dma_rd_beat_t;

  // DMA write data: dense bytes from byte 0
  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [BEAT_COUNT_W-1:0] bytes;
    logic                    last;
  } dma_wr_beat_t;

  typedef struct packed {
    logic [JOB_W-1:0]         job;
    logic [DMA_CONTEXT_W-1:0] slot;
    logic                     error;
  } dma_wr_resp_t;

  // AXI4 channels of the memory port
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // AES lane block stream
  typedef enum logic [2:0] {
    LANE_OP_J0      = 3'd0,
    LANE_OP_AAD     = 3'd1,
    LANE_OP_DATA    = 3'd2,
    LANE_OP_LEN     = 3'd3,
    LANE_OP_CBC_ENC = 3'd4,
    LANE_OP_CBC_DEC = 3'd5
  } lane_op_e;

  localparam int unsigned LANE_PACKET_W = 5;

  typedef struct packed {
    lane_op_e                 op;
    logic                     first;
    logic                     last;
    logic                     inbound;
    logic [4:0]               bytes;
    logic [127:0]             data;
    logic [127:0]             counter;
    logic [255:0]             key;
    key_size_e                key_size;
    logic [127:0]             hash_h1;
    logic [127:0]             hash_h2;
    logic [127:0]             hash_h3;
    logic [127:0]             hash_h4;
    logic [127:0]             icv;
    logic [LANE_PACKET_W-1:0] packet;
  } lane_in_t;

  typedef struct packed {
    logic                     tag_beat;
    logic                     last;
    logic [4:0]               bytes;
    logic [127:0]             data;
    logic                     icv_match;
    logic [LANE_PACKET_W-1:0] packet;
  } lane_out_t;

  // Error manager: ECC injection and scrubbing of the protected memories
  localparam int unsigned ECC_BIT_W = 11;
  localparam int unsigned SCRUB_ADDR_W = 16;
  localparam int unsigned SCRUB_COUNT_W = 8;

  // Corrected errors of one scrub, one per chunk
  typedef logic [SCRUB_COUNT_W-1:0] scrub_count_t;

  localparam int unsigned ECC_MEMORY_W = 4;

  typedef enum logic [ECC_MEMORY_W-1:0] {
    MEM_JOB_INFO   = 4'd0,
    MEM_JOB_RESULT = 4'd1,
    MEM_SA_STATE   = 4'd2,
    MEM_SA_PARAMS  = 4'd3,
    MEM_SA_KEYS    = 4'd4,
    MEM_SA_TAGS    = 4'd5,
    MEM_SA_POISON  = 4'd6,
    MEM_SA_WINDOW  = 4'd7,
    MEM_REORDER    = 4'd8,
    MEM_VICTIM     = 4'd9,
    MEM_SA_AUTH    = 4'd10
  } ecc_memory_e;

  // Code bits to flip on the next write, counted from bit 0 of the stored word
  typedef struct packed {
    logic [ECC_BIT_W-1:0] first;
    logic                 second_valid;
    logic [ECC_BIT_W-1:0] second;
  } ecc_inject_t;

  typedef struct packed {
    ecc_memory_e             memory;
    logic [SCRUB_ADDR_W-1:0] addr;
    scrub_count_t            corrected;
    logic                    uncorrectable;
  } scrub_result_t;

  // Watchdog limits count ticks of 64 cycles
  localparam int unsigned WDOG_LIMIT_W = 16;
  localparam int unsigned WDOG_TICK_W = 6;

  // Engine watchdog classes, one limit register each, counting ticks of 1,024 cycles
  typedef enum logic [2:0] {
    WDOG_ESP  = 3'd0,
    WDOG_SA   = 3'd1,
    WDOG_PKA  = 3'd2,
    WDOG_DRBG = 3'd3,
    WDOG_HASH = 3'd4
  } wdog_class_e;

  localparam int unsigned NUM_WDOG_CLASS = 5;
  localparam int unsigned WDOG_ENGINE_TICK_W = 10;

endpackage
