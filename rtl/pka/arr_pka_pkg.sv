// Public-key accelerator: instruction format, operand memory and internal streams
package arr_pka_pkg;

  import arr_pkg::*;

  // Operand words
  localparam int unsigned WORD_W = 64;
  localparam int unsigned PRODUCT_W = 2 * WORD_W;
  localparam int unsigned MAX_WORDS = 66;
  localparam int unsigned WORD_COUNT_W = 7;

  // Operand memory: two sides of four banks, one 64-bit word per bank and cycle
  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned BANKS_PER_SIDE = 4;
  localparam int unsigned NUM_BANKS = NUM_SIDES * BANKS_PER_SIDE;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_DEPTH = 1024;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SLOT_W = 4;

  // A multiplication reads B and N every cycle, so they must sit in different banks. A is
  // read once a row in a slot with no other read and may share a bank with either.
  typedef enum logic [1:0] {
    KIND_TABLE   = 2'd0,
    KIND_MODULUS = 2'd1,
    KIND_WORK    = 2'd2,
    KIND_FACTOR  = 2'd3
  } bank_kind_e;

  typedef struct packed {
    logic       side;
    bank_kind_e kind;
  } bank_t;

  // Operand named by an instruction: a slot of a bank, scaled by the job's slot size
  typedef struct packed {
    bank_t             bank;
    logic [SLOT_W-1:0] slot;
  } operand_t;

  // Physical word address
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0] offset;
  } word_addr_t;

  // Memory ports, one read and one write request per requester and cycle
  typedef struct packed {
    logic       valid;
    word_addr_t addr;
  } mem_read_t;

  typedef struct packed {
    logic              valid;
    word_addr_t        addr;
    logic [WORD_W-1:0] data;
  } mem_write_t;

  localparam int unsigned NUM_READERS = 10;
  localparam int unsigned READ_LANE0_A = 0;
  localparam int unsigned READ_LANE0_B = 1;
  localparam int unsigned READ_LANE0_N = 2;
  localparam int unsigned READ_LANE1_A = 3;
  localparam int unsigned READ_LANE1_B = 4;
  localparam int unsigned READ_LANE1_N = 5;
  localparam int unsigned READ_ADDER = 6;
  localparam int unsigned READ_SEQ = 7;
  localparam int unsigned READ_ADDER_Y = 8;
  localparam int unsigned READ_ADDER_N = 9;

  localparam int unsigned NUM_WRITERS = 5;
  localparam int unsigned WRITE_LANE0 = 0;
  localparam int unsigned WRITE_LANE1 = 1;
  localparam int unsigned WRITE_ADDER = 2;
  localparam int unsigned WRITE_HOST = 3;
  localparam int unsigned WRITE_HOST_MIRROR = 4;

  // Multiplier operand and result streams (fixed latency, no backpressure)
  localparam int unsigned MUL_LATENCY = 4;

  typedef struct packed {
    logic [WORD_W-1:0] a;
    logic [WORD_W-1:0] b;
  } mul_operands_t;

  // Montgomery lane command: D = A * B * 2^(-64 rows) mod N, with A < 2^(64 rows) and
  // A * B < 2^(64 rows) * N. The result is below 2N. nprime holds -N^-1 mod 2^64, which the
  // microcode keeps in the last word of the modulus slot. With narrow set, the top word of
  // B must be 0 or 1 and that of N zero, and the lane forms the top column without the
  // multipliers, so a row takes one cycle less. With square set, A and B name the same
  // operand, the command must be narrow with rows equal to cols, and the lane skips the
  // repeated a_i * a_j products. With chained set, B is the lane's previous result, with
  // the same modulus and size and no memory write since, and the lane may take b0 * n' from
  // that product instead of forming it.
  typedef struct packed {
    logic                    chained;
    logic                    square;
    logic                    narrow;
    word_addr_t              a;
    word_addr_t              b;
    word_addr_t              n;
    word_addr_t              d;
    word_addr_t              nprime;
    logic [WORD_COUNT_W-1:0] rows;
    logic [WORD_COUNT_W-1:0] cols;
  } mont_cmd_t;

  // Lane slots, one issued to the multipliers per cycle and followed down the lane. A column
  // slot carries one column, or two adjacent columns of a squaring row (pair) that hold only
  // m * n products. The a_i operand mode tells how the B word enters the a_i product.
  typedef enum logic [1:0] {
    SLOT_COLUMN,
    SLOT_SPARE,
    SLOT_BETA,
    SLOT_FIRST_M
  } mont_slot_kind_e;

  typedef enum logic [2:0] {
    AB_PLAIN,
    AB_DOUBLE_FIRST,
    AB_DOUBLE,
    AB_ZERO,
    AB_PAIR
  } mont_ab_mode_e;

  typedef struct packed {
    logic                    valid;
    mont_slot_kind_e         kind;
    mont_ab_mode_e           ab_mode;
    logic                    pair;
    logic [WORD_COUNT_W-1:0] col;
    logic                    first_row;
    logic                    last_row;
    logic                    last_col;
    logic                    narrow;
    logic                    top_double;
    logic                    top_carry_in;
    word_addr_t              d;
  } mont_slot_t;

  // Top stage width: the top column of a squaring adds up to 3 a_i
  localparam int unsigned MONT_TOP_W = WORD_W + 3;

  // Adder and shifter commands, one word a cycle when X, Y and N sit in three banks and one
  // every three cycles otherwise
  typedef enum logic [2:0] {
    ADD_OP_MODADD = 3'd0,
    ADD_OP_MODSUB = 3'd1,
    ADD_OP_CMP    = 3'd2,
    ADD_OP_COPY   = 3'd3,
    ADD_OP_CONST  = 3'd4,
    ADD_OP_SHR1   = 3'd5,
    ADD_OP_SHL1   = 3'd6
  } add_op_e;

  // Modular operations take X and Y below N and give a result below N. COPY zero-extends
  // X from source_words to words, CONST writes imm as word 0 and zeros above it.
  typedef struct packed {
    add_op_e                 op;
    word_addr_t              x;
    word_addr_t              y;
    word_addr_t              n;
    word_addr_t              d;
    logic [WORD_COUNT_W-1:0] words;
    logic [WORD_COUNT_W-1:0] source_words;
    logic [7:0]              imm;
  } add_cmd_t;

  typedef struct packed {
    logic equal;
    logic less;
  } add_flags_t;

  // Instruction format
  localparam int unsigned PC_W = 9;
  localparam int unsigned ROM_DEPTH = 1 << PC_W;
  localparam int unsigned LOOP_DEPTH = 2;
  localparam int unsigned CALL_DEPTH = 4;
  localparam int unsigned LOOP_COUNT_W = 10;

  typedef enum logic [4:0] {
    OP_NOP      = 5'd0,
    OP_MUL      = 5'd1,
    OP_MULW     = 5'd2,
    OP_MODADD   = 5'd3,
    OP_MODSUB   = 5'd4,
    OP_CMP      = 5'd5,
    OP_COPY     = 5'd6,
    OP_CONST    = 5'd7,
    OP_SHR1     = 5'd8,
    OP_SHL1     = 5'd9,
    OP_EXPINIT  = 5'd10,
    OP_EXPLOAD  = 5'd11,
    OP_EXPNORM  = 5'd12,
    OP_EXPSHIFT = 5'd13,
    OP_LOOP     = 5'd14,
    OP_CALL     = 5'd15,
    OP_RET      = 5'd16,
    OP_BRANCH   = 5'd17,
    OP_HALT     = 5'd18,
    OP_LADDER   = 5'd19,
    OP_MULB     = 5'd20,
    OP_SQR      = 5'd21
  } opcode_e;

  // Operand sizes in words, from the job's half size h and full size f
  typedef enum logic [2:0] {
    SIZE_HALF      = 3'd0,
    SIZE_HALF_LAZY = 3'd1,
    SIZE_FULL      = 3'd2,
    SIZE_FULL_LAZY = 3'd3,
    SIZE_FULL_WIDE = 3'd4,
    SIZE_ONE       = 3'd5
  } size_e;

  typedef enum logic [2:0] {
    COND_ALWAYS    = 3'd0,
    COND_EQUAL     = 3'd1,
    COND_NOT_EQUAL = 3'd2,
    COND_LESS      = 3'd3,
    COND_NOT_LESS  = 3'd4,
    COND_EXP_SET   = 3'd5,
    COND_EXP_CLEAR = 3'd6
  } cond_e;

  typedef enum logic [1:0] {
    COUNT_IMM      = 2'd0,
    COUNT_SIZE     = 2'd1,
    COUNT_EXP_BITS = 2'd2
  } count_source_e;

  // Routine results carried by HALT
  typedef enum logic [1:0] {
    HALT_OK        = 2'd0,
    HALT_MALFORMED = 2'd1,
    HALT_FAULT     = 2'd2,
    HALT_INVALID   = 2'd3
  } halt_status_e;

  typedef struct packed {
    opcode_e         opcode;
    logic            dual;
    operand_t        a;
    operand_t        b;
    operand_t        n;
    operand_t        d;
    size_e           rows;
    size_e           cols;
    cond_e           cond;
    count_source_e   count_source;
    logic [PC_W-1:0] target;
    logic [7:0]      imm;
  } instr_t;

  // Window width of the fixed-window exponentiation
  localparam int unsigned WINDOW_W = 4;

  // Sequencer start: routine entry and sizes in words
  typedef struct packed {
    logic [PC_W-1:0]         entry;
    logic [WORD_COUNT_W-1:0] half_words;
    logic [2:0]              slot_shift;
    logic [2:0]              table_shift;
  } seq_start_t;

  // Job operation byte: class in bits 7:6, operation of the class below
  localparam logic [7:0] PKA_OP_RSA_PUBLIC = 8'h00;
  localparam logic [7:0] PKA_OP_RSA_PRIVATE = 8'h01;
  localparam int unsigned RSA_MIN_HALF_WORDS = 8;
  localparam int unsigned RSA_MAX_HALF_WORDS = 32;
  localparam logic [7:0] PKA_OP_ECDSA_SIGN = 8'h40;
  localparam logic [7:0] PKA_OP_ECDSA_VERIFY = 8'h41;
  localparam logic [7:0] PKA_OP_ECDH_KEYGEN = 8'h80;
  localparam logic [7:0] PKA_OP_ECDH_SHARED = 8'h81;

  // Curve codes of the job's curve byte
  localparam logic [7:0] CURVE_P256 = 8'd1;
  localparam logic [7:0] CURVE_P384 = 8'd2;

  // Job decode: routine, key record layout, sizes and transfer lengths in words
  localparam int unsigned KEY_COUNT_W = 10;

  typedef enum logic [2:0] {
    JOB_RSA_PUBLIC,
    JOB_RSA_PRIVATE,
    JOB_ECDSA_SIGN,
    JOB_ECDSA_VERIFY,
    JOB_ECDH_KEYGEN,
    JOB_ECDH_SHARED
  } job_kind_e;

  typedef enum logic [2:0] {
    LAYOUT_RSA_PUBLIC,
    LAYOUT_RSA_PRIVATE,
    LAYOUT_ECC_PRIVATE,
    LAYOUT_ECC_PUBLIC
  } key_layout_e;

  typedef struct packed {
    size_e             size;
    bank_t             bank;
    logic [SLOT_W-1:0] slot;
    logic              last_word;
  } key_segment_t;

  typedef struct packed {
    logic                    supported;
    job_kind_e               kind;
    key_layout_e             key_layout;
    logic                    ecc;
    logic                    p384;
    logic [WORD_COUNT_W-1:0] half_words;
    logic [WORD_COUNT_W-1:0] full_words;
    logic [2:0]              slot_shift;
    logic [2:0]              table_shift;
    logic [KEY_COUNT_W-1:0]  key_words;
    logic [WORD_COUNT_W-1:0] input_words;
    logic [WORD_COUNT_W-1:0] output_words;
    logic [2:0]              random_count;
  } job_plan_t;

  // Key unwrap port to the key store's AES core. The wrapped blob goes out 64 bits at a
  // time, the plaintext key words come back in order, and the last response word carries
  // the integrity result.
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              last;
  } unwrap_req_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              last;
    logic              fail;
  } unwrap_rsp_t;

endpackage
