// PKA microcode routines
package arr_pka_ucode_pkg;

  import arr_pka_pkg::*;

  // Banks
  localparam bank_t TABLE0 = '{side: 1'b0, kind: KIND_TABLE};
  localparam bank_t TABLE1 = '{side: 1'b1, kind: KIND_TABLE};
  localparam bank_t MODULUS0 = '{side: 1'b0, kind: KIND_MODULUS};
  localparam bank_t MODULUS1 = '{side: 1'b1, kind: KIND_MODULUS};
  localparam bank_t WORK0 = '{side: 1'b0, kind: KIND_WORK};
  localparam bank_t WORK1 = '{side: 1'b1, kind: KIND_WORK};
  localparam bank_t FACTOR0 = '{side: 1'b0, kind: KIND_FACTOR};
  localparam bank_t FACTOR1 = '{side: 1'b1, kind: KIND_FACTOR};

  // Operands loaded with the job. Side 0 holds the p half and the full-size values, side 1
  // the q half; a dual instruction names side 0 and runs the same on side 1.
  localparam operand_t PRIME = '{bank: MODULUS0, slot: 4'd0};
  localparam operand_t Q_PRIME = '{bank: MODULUS1, slot: 4'd0};
  localparam operand_t EXPONENT = '{bank: MODULUS0, slot: 4'd1};
  localparam operand_t INPUT = '{bank: MODULUS0, slot: 4'd2};
  localparam operand_t MODULUS = '{bank: MODULUS0, slot: 4'd3};
  localparam operand_t PUBLIC_EXPONENT = '{bank: MODULUS1, slot: 4'd3};
  localparam operand_t PRIME_R2 = '{bank: FACTOR0, slot: 4'd0};
  localparam operand_t ONE = '{bank: FACTOR0, slot: 4'd1};
  localparam operand_t Q_INVERSE = '{bank: FACTOR0, slot: 4'd2};
  localparam operand_t MODULUS_R2 = '{bank: FACTOR0, slot: 4'd3};
  localparam operand_t ONE_SIDE1 = '{bank: '{side: 1'b1, kind: KIND_FACTOR}, slot: 4'd1};
  localparam operand_t TABLE_ONE_SIDE1 = '{bank: '{side: 1'b1, kind: KIND_TABLE}, slot: 4'd0};

  // Working values
  localparam operand_t X0 = '{bank: WORK0, slot: 4'd0};
  localparam operand_t X1 = '{bank: WORK0, slot: 4'd1};
  localparam operand_t X0_SIDE1 = '{bank: WORK1, slot: 4'd0};
  localparam operand_t X1_SIDE1 = '{bank: WORK1, slot: 4'd1};
  localparam operand_t TEMP_A_SIDE1 = '{bank: WORK1, slot: 4'd3};
  localparam operand_t TEMP_B_SIDE1 = '{bank: WORK1, slot: 4'd4};
  localparam operand_t BASE_MONT_SIDE1 = '{bank: WORK1, slot: 4'd6};
  localparam operand_t TEMP_C_SIDE1 = '{bank: WORK1, slot: 4'd7};
  localparam operand_t HALF_RESULT = '{bank: WORK0, slot: 4'd2};
  localparam operand_t Q_HALF_RESULT = '{bank: WORK1, slot: 4'd2};
  localparam operand_t TEMP_A = '{bank: WORK0, slot: 4'd3};
  localparam operand_t TEMP_B = '{bank: WORK0, slot: 4'd4};
  localparam operand_t RESULT = '{bank: WORK0, slot: 4'd5};
  localparam operand_t BASE_MONT = '{bank: WORK0, slot: 4'd6};
  localparam operand_t TEMP_C = '{bank: WORK0, slot: 4'd7};
  localparam operand_t COUNTER = '{bank: WORK0, slot: 4'd8};
  localparam operand_t TEMP_D = '{bank: WORK0, slot: 4'd9};

  // ECC curve constants, loaded with the job, and values derived from them
  localparam operand_t EC_P = '{bank: MODULUS0, slot: 4'd0};
  localparam operand_t EC_N = '{bank: MODULUS0, slot: 4'd1};
  localparam operand_t EC_R2P = '{bank: FACTOR0, slot: 4'd0};
  localparam operand_t EC_R2N = '{bank: FACTOR0, slot: 4'd1};
  localparam operand_t EC_B = '{bank: FACTOR0, slot: 4'd2};
  localparam operand_t EC_GX = '{bank: FACTOR0, slot: 4'd3};
  localparam operand_t EC_GY = '{bank: FACTOR0, slot: 4'd4};
  localparam operand_t EC_ONE = '{bank: FACTOR0, slot: 4'd5};
  localparam operand_t EC_ONE_P = '{bank: FACTOR0, slot: 4'd6};
  localparam operand_t EC_ONE_N = '{bank: FACTOR0, slot: 4'd15};
  localparam operand_t EC_B_M = '{bank: FACTOR0, slot: 4'd7};
  localparam operand_t EC_GX_M = '{bank: FACTOR0, slot: 4'd8};
  localparam operand_t EC_GY_M = '{bank: FACTOR0, slot: 4'd9};
  localparam operand_t EC_P_MINUS2 = '{bank: FACTOR0, slot: 4'd10};
  localparam operand_t EC_N_MINUS2 = '{bank: FACTOR0, slot: 4'd11};
  localparam operand_t EC_TWO = '{bank: FACTOR0, slot: 4'd12};
  localparam operand_t EC_ZERO = '{bank: FACTOR0, slot: 4'd13};
  localparam operand_t EC_ALL_ONES = '{bank: FACTOR0, slot: 4'd14};

  // Copy of p for lane 1 products, with -p^-1 in its last word
  localparam operand_t EC_P_SIDE1 = '{bank: MODULUS1, slot: 4'd3};

  // ECC key, input and random words as the job front end places them
  localparam operand_t EC_D = '{bank: FACTOR1, slot: 4'd0};
  localparam operand_t EC_QX = '{bank: FACTOR1, slot: 4'd1};
  localparam operand_t EC_QY = '{bank: FACTOR1, slot: 4'd2};
  localparam operand_t EC_IN0 = '{bank: MODULUS1, slot: 4'd0};
  localparam operand_t EC_IN1 = '{bank: MODULUS1, slot: 4'd1};
  localparam operand_t EC_IN2 = '{bank: MODULUS1, slot: 4'd2};
  localparam operand_t EC_BLIND = '{bank: MODULUS1, slot: 4'd8};
  localparam operand_t EC_NONCE = '{bank: MODULUS1, slot: 4'd9};

  // Ladder points. The swap bit flips table slot bit 3, so R0 and R1 trade places. The y
  // coordinates sit on side 1 so that a product of two of them can pair with one of x or z.
  localparam operand_t R0_X = '{bank: TABLE0, slot: 4'd0};
  localparam operand_t R0_Y = '{bank: TABLE1, slot: 4'd1};
  localparam operand_t R0_Z = '{bank: TABLE0, slot: 4'd2};
  localparam operand_t R1_X = '{bank: TABLE0, slot: 4'd8};
  localparam operand_t R1_Y = '{bank: TABLE1, slot: 4'd9};
  localparam operand_t R1_Z = '{bank: TABLE0, slot: 4'd10};

  // Formula temporaries and the result slots read by the front end
  localparam operand_t T0 = '{bank: WORK0, slot: 4'd0};
  localparam operand_t T1 = '{bank: WORK0, slot: 4'd1};
  localparam operand_t T2 = '{bank: WORK0, slot: 4'd2};
  localparam operand_t T3 = '{bank: WORK0, slot: 4'd3};
  localparam operand_t T4 = '{bank: WORK0, slot: 4'd4};
  localparam operand_t T5 = '{bank: WORK0, slot: 4'd6};
  localparam operand_t X3 = '{bank: WORK0, slot: 4'd7};
  localparam operand_t Y3 = '{bank: WORK0, slot: 4'd8};
  localparam operand_t Z3 = '{bank: WORK0, slot: 4'd9};
  localparam operand_t SCRATCH = '{bank: WORK0, slot: 4'd10};
  localparam operand_t CURVE_LEFT = '{bank: WORK0, slot: 4'd12};
  localparam operand_t CURVE_RIGHT = '{bank: WORK0, slot: 4'd13};
  localparam operand_t OUT_HIGH = '{bank: WORK0, slot: 4'd11};
  localparam operand_t OUT_LOW = '{bank: WORK0, slot: 4'd5};

  // Lane 1 product results, and temporaries of the point formulas in two more banks, so that
  // paired products and most additions find their operands in different banks
  localparam operand_t SCRATCH_B = '{bank: WORK1, slot: 4'd11};
  localparam operand_t T6 = '{bank: WORK1, slot: 4'd12};
  localparam operand_t T7 = '{bank: WORK1, slot: 4'd13};
  localparam operand_t T8 = '{bank: WORK1, slot: 4'd14};
  localparam operand_t T9 = '{bank: WORK1, slot: 4'd15};
  localparam operand_t T10 = '{bank: FACTOR1, slot: 4'd12};
  localparam operand_t T11 = '{bank: FACTOR1, slot: 4'd13};
  localparam operand_t T12 = '{bank: FACTOR1, slot: 4'd14};

  // ECC working values
  localparam operand_t BASE_X = '{bank: WORK1, slot: 4'd0};
  localparam operand_t BASE_Y = '{bank: WORK1, slot: 4'd1};
  localparam operand_t SCALAR = '{bank: WORK1, slot: 4'd2};
  localparam operand_t SAVE_X = '{bank: WORK1, slot: 4'd3};
  localparam operand_t SAVE_Y = '{bank: WORK1, slot: 4'd4};
  localparam operand_t SAVE_Z = '{bank: WORK1, slot: 4'd5};
  localparam operand_t AFFINE_X = '{bank: WORK1, slot: 4'd6};
  localparam operand_t AFFINE_Y = '{bank: WORK1, slot: 4'd7};
  localparam operand_t ACC = '{bank: WORK1, slot: 4'd8};
  localparam operand_t SQUARE = '{bank: WORK1, slot: 4'd9};
  localparam operand_t INVERSE_INPUT = '{bank: WORK1, slot: 4'd10};
  localparam operand_t NONCE = '{bank: FACTOR1, slot: 4'd3};
  localparam operand_t SIGNATURE_R = '{bank: FACTOR1, slot: 4'd4};
  localparam operand_t SIGNATURE_S = '{bank: FACTOR1, slot: 4'd5};
  localparam operand_t U1 = '{bank: FACTOR1, slot: 4'd6};
  localparam operand_t U2 = '{bank: FACTOR1, slot: 4'd7};
  localparam operand_t POINT_X = '{bank: FACTOR1, slot: 4'd8};
  localparam operand_t POINT_Y = '{bank: FACTOR1, slot: 4'd9};
  localparam operand_t Q_X_M = '{bank: FACTOR1, slot: 4'd10};
  localparam operand_t Q_Y_M = '{bank: FACTOR1, slot: 4'd11};

  function automatic operand_t table_entry(input logic [SLOT_W-1:0] index);
    return '{bank: TABLE0, slot: index};
  endfunction

  // Instruction builders
  localparam operand_t NO_OPERAND = '{bank: TABLE0, slot: 4'd0};

  localparam instr_t NOP = '{
      opcode: OP_NOP,
      dual: 1'b0,
      a: NO_OPERAND,
      b: NO_OPERAND,
      n: NO_OPERAND,
      d: NO_OPERAND,
      rows: SIZE_ONE,
      cols: SIZE_ONE,
      cond: COND_ALWAYS,
      count_source: COUNT_IMM,
      target: '0,
      imm: '0
  };

  function automatic instr_t mul(input operand_t a, input operand_t b, input operand_t n,
                                 input operand_t d, input size_e rows, input size_e cols,
                                 input logic dual);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_MUL;
    instr.a = a;
    instr.b = b;
    instr.n = n;
    instr.d = d;
    instr.rows = rows;
    instr.cols = cols;
    instr.dual = dual;
    return instr;
  endfunction

  function automatic instr_t mul_window(input operand_t b, input operand_t n, input operand_t d,
                                        input size_e size);
    instr_t instr;
    instr = mul(table_entry(0), b, n, d, size, size, 1'b1);
    instr.opcode = OP_MULW;
    return instr;
  endfunction

  function automatic instr_t adder(input opcode_e opcode, input operand_t x, input operand_t y,
                                   input operand_t n, input operand_t d, input size_e size);
    instr_t instr;
    instr = NOP;
    instr.opcode = opcode;
    instr.a = x;
    instr.b = y;
    instr.n = n;
    instr.d = d;
    instr.rows = size;
    instr.cols = size;
    return instr;
  endfunction

  function automatic instr_t copy(input operand_t x, input size_e source, input operand_t d,
                                  input size_e size);
    instr_t instr;
    instr = adder(OP_COPY, x, x, x, d, size);
    instr.rows = source;
    return instr;
  endfunction

  function automatic instr_t constant(input logic [7:0] value, input operand_t d,
                                      input size_e size);
    instr_t instr;
    instr = adder(OP_CONST, d, d, d, d, size);
    instr.imm = value;
    return instr;
  endfunction

  function automatic instr_t exponent_op(input opcode_e opcode, input operand_t a,
                                         input size_e size, input logic dual);
    instr_t instr;
    instr = NOP;
    instr.opcode = opcode;
    instr.a = a;
    instr.cols = size;
    instr.dual = dual;
    return instr;
  endfunction

  function automatic instr_t loop(input count_source_e source, input logic [7:0] count,
                                  input size_e size, input logic [PC_W-1:0] end_pc);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_LOOP;
    instr.count_source = source;
    instr.imm = count;
    instr.cols = size;
    instr.target = end_pc;
    return instr;
  endfunction

  function automatic instr_t branch(input cond_e cond, input logic [PC_W-1:0] target);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_BRANCH;
    instr.cond = cond;
    instr.target = target;
    return instr;
  endfunction

  function automatic instr_t call(input logic [PC_W-1:0] target);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_CALL;
    instr.target = target;
    return instr;
  endfunction

  function automatic instr_t halt(input halt_status_e status);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_HALT;
    instr.imm = 8'(status);
    return instr;
  endfunction

  function automatic instr_t return_op();
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_RET;
    return instr;
  endfunction

  localparam instr_t RET = return_op();

  function automatic instr_t sqr(input operand_t x, input operand_t n, input operand_t d,
                                 input size_e size, input logic dual);
    instr_t instr;
    instr = mul(x, x, n, d, size, size, dual);
    instr.opcode = OP_SQR;
    return instr;
  endfunction

  // Half-size products of the CRT exponentiation, on both sides
  function automatic instr_t square(input operand_t x, input operand_t d);
    return sqr(x, '{bank: MODULUS0, slot: 4'd0}, d, SIZE_HALF_LAZY, 1'b1);
  endfunction

  function automatic instr_t table_step(input logic [SLOT_W-1:0] index);
    return mul(
        table_entry(
            index - 1
        ),
        table_entry(
            1
        ),
        '{bank: MODULUS0, slot: 4'd0},
        table_entry(
            index
        ),
        SIZE_HALF_LAZY,
        SIZE_HALF_LAZY,
        1'b1
    );
  endfunction

  // ECC field operations, every value h + 1 words. A product lands in SCRATCH and a
  // reduction brings it below the modulus. The lane must not write a slot it is still
  // reading, so products never go straight to one of their own operands.
  function automatic instr_t product(input operand_t a, input operand_t b, input operand_t n,
                                     input operand_t d);
    return mul(a, b, n, d, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
  endfunction

  function automatic instr_t reduce(input operand_t n, input operand_t d);
    return adder(OP_MODADD, SCRATCH, EC_ZERO, n, d, SIZE_HALF_LAZY);
  endfunction

  // Product on lane 1 beside the lane 0 product just before it, with its result in SCRATCH_B
  function automatic instr_t product_b(input operand_t a, input operand_t b);
    instr_t instr;
    instr = mul(a, b, EC_P_SIDE1, SCRATCH_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
    instr.opcode = OP_MULB;
    return instr;
  endfunction

  function automatic instr_t reduce_b(input operand_t d);
    return adder(OP_MODADD, SCRATCH_B, EC_ZERO, EC_P, d, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_add(input operand_t x, input operand_t y, input operand_t n,
                                       input operand_t d);
    return adder(OP_MODADD, x, y, n, d, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_sub(input operand_t x, input operand_t y, input operand_t n,
                                       input operand_t d);
    return adder(OP_MODSUB, x, y, n, d, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_compare(input operand_t x, input operand_t y);
    return adder(OP_CMP, x, y, y, SCRATCH, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_copy(input operand_t x, input operand_t d);
    return copy(x, SIZE_HALF_LAZY, d, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_constant(input logic [7:0] value, input operand_t d);
    return constant(value, d, SIZE_HALF_LAZY);
  endfunction

  function automatic instr_t field_double(input operand_t x, input operand_t d);
    return adder(OP_SHL1, x, x, x, d, SIZE_HALF_LAZY);
  endfunction

  // With take set, the swap bit becomes the next scalar bit; without, it is cleared
  function automatic instr_t ladder_step(input logic take);
    instr_t instr;
    instr = NOP;
    instr.opcode = OP_LADDER;
    instr.imm = {7'd0, take};
    return instr;
  endfunction

  // Routine entries and labels
  localparam logic [PC_W-1:0] RSA_CRT = 9'd0;
  localparam logic [PC_W-1:0] CRT_WINDOW_END = 9'd36;
  localparam logic [PC_W-1:0] CRT_MALFORMED = 9'd54;
  localparam logic [PC_W-1:0] CRT_FAULT = 9'd55;
  localparam logic [PC_W-1:0] RSA_PUBLIC = 9'd56;
  localparam logic [PC_W-1:0] POWER_PUBLIC = 9'd63;
  localparam logic [PC_W-1:0] POWER_SKIP = 9'd73;
  localparam logic [PC_W-1:0] POWER_END = 9'd74;
  localparam logic [PC_W-1:0] MODMUL = 9'd78;
  localparam logic [PC_W-1:0] CRT_CHECK_FAULT_P = 9'd138;
  localparam logic [PC_W-1:0] CRT_CHECK_COMPARE = 9'd154;
  localparam logic [PC_W-1:0] CRT_CHECK_POWER = 9'd492;
  localparam logic [PC_W-1:0] CRT_CHECK_SKIP = 9'd503;
  localparam logic [PC_W-1:0] CRT_CHECK_END = 9'd505;
  localparam logic [PC_W-1:0] TEST_FLOW = 9'd80;
  localparam logic [PC_W-1:0] TEST_ADD_TWO = 9'd114;
  localparam logic [PC_W-1:0] TEST_LOOP_SUB = 9'd117;
  localparam logic [PC_W-1:0] TEST_CALL_DEEP = 9'd120;
  localparam logic [PC_W-1:0] TEST_LOOP_OVERFLOW = 9'd131;
  localparam logic [PC_W-1:0] TEST_CALL_OVERFLOW = 9'd136;
  localparam logic [PC_W-1:0] TEST_RETURN_EMPTY = 9'd137;
  localparam logic [PC_W-1:0] TEST_ADDER = 9'd140;
  localparam logic [PC_W-1:0] TEST_COPY = 9'd148;
  localparam logic [PC_W-1:0] MODSQR = 9'd152;
  localparam logic [PC_W-1:0] EC_MALFORMED = 9'd160;
  localparam logic [PC_W-1:0] EC_FAULT = 9'd161;
  localparam logic [PC_W-1:0] EC_INVALID = 9'd162;
  localparam logic [PC_W-1:0] EC_SETUP = 9'd163;
  localparam logic [PC_W-1:0] EC_CHECK_SCALAR = 9'd179;
  localparam logic [PC_W-1:0] EC_CHECK_POINT = 9'd184;
  localparam logic [PC_W-1:0] EC_ON_CURVE = 9'd195;
  localparam logic [PC_W-1:0] EC_INVERT_P = 9'd207;
  localparam logic [PC_W-1:0] EC_INVERT_P_SKIP = 9'd216;
  localparam logic [PC_W-1:0] EC_INVERT_P_END = 9'd217;
  localparam logic [PC_W-1:0] EC_INVERT_N = 9'd219;
  localparam logic [PC_W-1:0] EC_INVERT_N_SKIP = 9'd228;
  localparam logic [PC_W-1:0] EC_INVERT_N_END = 9'd229;
  localparam logic [PC_W-1:0] EC_TO_AFFINE = 9'd231;
  localparam logic [PC_W-1:0] EC_BLINDING = 9'd240;
  localparam logic [PC_W-1:0] EC_BLINDING_END = 9'd248;
  localparam logic [PC_W-1:0] EC_LADDER = 9'd252;
  localparam logic [PC_W-1:0] EC_LADDER_END = 9'd265;
  localparam logic [PC_W-1:0] EC_POINT_ADD = 9'd267;
  localparam logic [PC_W-1:0] EC_POINT_DOUBLE = 9'd325;
  localparam logic [PC_W-1:0] EC_SIGN = 9'd373;
  localparam logic [PC_W-1:0] EC_VERIFY = 9'd411;
  localparam logic [PC_W-1:0] EC_KEYGEN = 9'd465;
  localparam logic [PC_W-1:0] EC_SHARED = 9'd478;

  // Test counter step: COUNTER = COUNTER + 1 mod PRIME, one word
  localparam instr_t COUNT = adder(OP_MODADD, COUNTER, ONE, PRIME, COUNTER, SIZE_ONE);

  function automatic instr_t test_rom(input logic [PC_W-1:0] pc);
    case (pc)
      // Loops, calls and branches, each adding a known count to COUNTER (45 in all)
      9'd80: return constant(8'd0, COUNTER, SIZE_ONE);
      9'd81: return constant(8'd1, ONE, SIZE_ONE);
      9'd82: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 9'd83);
      9'd83: return COUNT;
      9'd84: return loop(COUNT_IMM, 8'd0, SIZE_ONE, 9'd85);
      9'd85: return COUNT;
      9'd86: return loop(COUNT_IMM, 8'd1, SIZE_ONE, 9'd87);
      9'd87: return COUNT;

      // Nested loops sharing an end, then with their own ends
      9'd88: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd90);
      9'd89: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 9'd90);
      9'd90: return COUNT;
      9'd91: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd95);
      9'd92: return COUNT;
      9'd93: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 9'd94);
      9'd94: return COUNT;
      9'd95: return COUNT;

      // Calls from a loop body, a loop inside a called routine, calls four deep
      9'd96:  return loop(COUNT_IMM, 8'd3, SIZE_ONE, 9'd98);
      9'd97:  return call(TEST_ADD_TWO);
      9'd98:  return COUNT;
      9'd99:  return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd101);
      9'd100: return call(TEST_LOOP_SUB);
      9'd101: return COUNT;
      9'd102: return call(TEST_CALL_DEEP);

      // Branches on the compare flags
      9'd103: return adder(OP_CMP, COUNTER, COUNTER, PRIME, TEMP_A, SIZE_ONE);
      9'd104: return branch(COND_NOT_EQUAL, 9'd106);
      9'd105: return COUNT;
      9'd106: return branch(COND_EQUAL, 9'd108);
      9'd107: return COUNT;
      9'd108: return adder(OP_CMP, ONE, COUNTER, PRIME, TEMP_A, SIZE_ONE);
      9'd109: return branch(COND_NOT_LESS, 9'd111);
      9'd110: return COUNT;
      9'd111: return branch(COND_LESS, 9'd113);
      9'd112: return COUNT;
      9'd113: return halt(HALT_OK);

      9'd114: return COUNT;
      9'd115: return COUNT;
      9'd116: return RET;

      9'd117: return loop(COUNT_IMM, 8'd4, SIZE_ONE, 9'd118);
      9'd118: return COUNT;
      9'd119: return RET;

      9'd120: return COUNT;
      9'd121: return call(9'd123);
      9'd122: return RET;
      9'd123: return COUNT;
      9'd124: return call(9'd126);
      9'd125: return RET;
      9'd126: return COUNT;
      9'd127: return call(9'd129);
      9'd128: return RET;
      9'd129: return COUNT;
      9'd130: return RET;

      // Stack limits: each of these must stop with an error
      9'd131: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd134);
      9'd132: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd134);
      9'd133: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 9'd134);
      9'd134: return COUNT;
      9'd135: return halt(HALT_OK);
      9'd136: return call(TEST_CALL_OVERFLOW);
      9'd137: return RET;

      // Adder and shifter on X0 and X1 below PRIME; the status tells whether X0 < X1
      9'd140: return adder(OP_MODADD, X0, X1, PRIME, TEMP_A, SIZE_HALF);
      9'd141: return adder(OP_MODSUB, X0, X1, PRIME, TEMP_B, SIZE_HALF);
      9'd142: return adder(OP_SHL1, X0, X0, X0, TEMP_C, SIZE_HALF);
      9'd143: return adder(OP_SHR1, X0, X0, X0, TEMP_D, SIZE_HALF);
      9'd144: return adder(OP_CMP, X0, X1, PRIME, TEMP_A, SIZE_HALF);
      9'd145: return branch(COND_LESS, 9'd147);
      9'd146: return halt(HALT_OK);
      9'd147: return halt(HALT_MALFORMED);

      // Copies and a constant, from X0 and table entry 2, over longer and shorter sizes
      9'd148: return copy(X0, SIZE_HALF, TEMP_A, SIZE_FULL_WIDE);
      9'd149: return copy(table_entry(2), SIZE_HALF_LAZY, TEMP_B, SIZE_HALF_LAZY);
      9'd150: return constant(8'd77, TEMP_C, SIZE_FULL);
      9'd151: return halt(HALT_OK);

      // One squaring on both sides, X1 = X0^2 * 2^(-64 rows) mod PRIME
      9'd152:  return sqr(X0, PRIME, X1, SIZE_HALF_LAZY, 1'b1);
      9'd153:  return halt(HALT_OK);
      default: return halt(HALT_FAULT);
    endcase
  endfunction

  // ECC routines: P-256 and P-384 share every routine, sized by the job's h
  function automatic instr_t ecc_rom(input logic [PC_W-1:0] pc);
    case (pc)
      // Routine endings
      9'd160: return halt(HALT_MALFORMED);
      9'd161: return halt(HALT_FAULT);
      9'd162: return halt(HALT_INVALID);

      // Curve setup: small integers and the Montgomery forms of 1, b and G
      9'd163: return field_constant(8'd1, EC_ONE);
      9'd164: return field_constant(8'd2, EC_TWO);
      9'd165: return field_sub(EC_ZERO, EC_ONE, EC_ZERO, EC_ALL_ONES);
      9'd166: return field_sub(EC_P, EC_TWO, EC_ZERO, EC_P_MINUS2);
      9'd167: return field_sub(EC_N, EC_TWO, EC_ZERO, EC_N_MINUS2);
      9'd168: return product(EC_R2P, EC_ONE, EC_P, SCRATCH);
      9'd169: return reduce(EC_P, EC_ONE_P);
      9'd170: return product(EC_R2N, EC_ONE, EC_N, SCRATCH);
      9'd171: return reduce(EC_N, EC_ONE_N);
      9'd172: return product(EC_B, EC_R2P, EC_P, SCRATCH);
      9'd173: return reduce(EC_P, EC_B_M);
      9'd174: return product(EC_GX, EC_R2P, EC_P, SCRATCH);
      9'd175: return reduce(EC_P, EC_GX_M);
      9'd176: return product(EC_GY, EC_R2P, EC_P, SCRATCH);
      9'd177: return reduce(EC_P, EC_GY_M);
      9'd178: return RET;

      // Private scalar d in [1, n - 1]
      9'd179: return field_compare(EC_D, EC_ZERO);
      9'd180: return branch(COND_EQUAL, EC_MALFORMED);
      9'd181: return field_compare(EC_D, EC_N);
      9'd182: return branch(COND_NOT_LESS, EC_MALFORMED);
      9'd183: return RET;

      // Input point below p and on the curve, left in AFFINE_X and AFFINE_Y
      9'd184: return field_compare(POINT_X, EC_P);
      9'd185: return branch(COND_NOT_LESS, EC_MALFORMED);
      9'd186: return field_compare(POINT_Y, EC_P);
      9'd187: return branch(COND_NOT_LESS, EC_MALFORMED);
      9'd188: return product(POINT_X, EC_R2P, EC_P, SCRATCH);
      9'd189: return reduce(EC_P, AFFINE_X);
      9'd190: return product(POINT_Y, EC_R2P, EC_P, SCRATCH);
      9'd191: return reduce(EC_P, AFFINE_Y);
      9'd192: return call(EC_ON_CURVE);
      9'd193: return branch(COND_NOT_EQUAL, EC_MALFORMED);
      9'd194: return RET;

      // On-curve test of AFFINE_X and AFFINE_Y, equal when y^2 = x^3 - 3x + b
      9'd195: return product(AFFINE_X, AFFINE_X, EC_P, SCRATCH);
      9'd196: return reduce(EC_P, CURVE_LEFT);
      9'd197: return product(CURVE_LEFT, AFFINE_X, EC_P, SCRATCH);
      9'd198: return reduce(EC_P, CURVE_LEFT);
      9'd199: return field_add(AFFINE_X, AFFINE_X, EC_P, CURVE_RIGHT);
      9'd200: return field_add(CURVE_RIGHT, AFFINE_X, EC_P, CURVE_RIGHT);
      9'd201: return field_sub(CURVE_LEFT, CURVE_RIGHT, EC_P, CURVE_LEFT);
      9'd202: return field_add(CURVE_LEFT, EC_B_M, EC_P, CURVE_LEFT);
      9'd203: return product(AFFINE_Y, AFFINE_Y, EC_P, SCRATCH);
      9'd204: return reduce(EC_P, CURVE_RIGHT);
      9'd205: return field_compare(CURVE_LEFT, CURVE_RIGHT);
      9'd206: return RET;

      // ACC = INVERSE_INPUT^(p - 2) mod p, branching only on the public exponent
      9'd207: return field_copy(EC_ONE_P, ACC);
      9'd208: return exponent_op(OP_EXPINIT, EC_P_MINUS2, SIZE_HALF, 1'b0);
      9'd209: return loop(COUNT_SIZE, 8'd0, SIZE_HALF, EC_INVERT_P_END);
      9'd210: return exponent_op(OP_EXPLOAD, EC_P_MINUS2, SIZE_ONE, 1'b0);
      9'd211: return loop(COUNT_IMM, 8'd64, SIZE_ONE, EC_INVERT_P_END);
      9'd212: return product(ACC, ACC, EC_P, SQUARE);
      9'd213: return branch(COND_EXP_CLEAR, EC_INVERT_P_SKIP);
      9'd214: return product(SQUARE, INVERSE_INPUT, EC_P, ACC);
      9'd215: return branch(COND_ALWAYS, EC_INVERT_P_END);
      9'd216: return field_copy(SQUARE, ACC);
      9'd217: return exponent_op(OP_EXPSHIFT, EC_P_MINUS2, SIZE_ONE, 1'b0);
      9'd218: return RET;

      // ACC = INVERSE_INPUT^(n - 2) mod n
      9'd219: return field_copy(EC_ONE_N, ACC);
      9'd220: return exponent_op(OP_EXPINIT, EC_N_MINUS2, SIZE_HALF, 1'b0);
      9'd221: return loop(COUNT_SIZE, 8'd0, SIZE_HALF, EC_INVERT_N_END);
      9'd222: return exponent_op(OP_EXPLOAD, EC_N_MINUS2, SIZE_ONE, 1'b0);
      9'd223: return loop(COUNT_IMM, 8'd64, SIZE_ONE, EC_INVERT_N_END);
      9'd224: return product(ACC, ACC, EC_N, SQUARE);
      9'd225: return branch(COND_EXP_CLEAR, EC_INVERT_N_SKIP);
      9'd226: return product(SQUARE, INVERSE_INPUT, EC_N, ACC);
      9'd227: return branch(COND_ALWAYS, EC_INVERT_N_END);
      9'd228: return field_copy(SQUARE, ACC);
      9'd229: return exponent_op(OP_EXPSHIFT, EC_N_MINUS2, SIZE_ONE, 1'b0);
      9'd230: return RET;

      // R0 to affine coordinates, which must lie on the curve
      9'd231: return field_copy(R0_Z, INVERSE_INPUT);
      9'd232: return call(EC_INVERT_P);
      9'd233: return product(R0_X, ACC, EC_P, SCRATCH);
      9'd234: return reduce(EC_P, AFFINE_X);
      9'd235: return product(R0_Y, ACC, EC_P, SCRATCH);
      9'd236: return reduce(EC_P, AFFINE_Y);
      9'd237: return call(EC_ON_CURVE);
      9'd238: return branch(COND_NOT_EQUAL, EC_FAULT);
      9'd239: return RET;

      // SCALAR = SCALAR + b n, with b the low word of the blinding word
      9'd240: return field_copy(EC_ZERO, R0_X);
      9'd241: return field_copy(EC_N, R1_X);
      9'd242: return field_copy(EC_ZERO, ACC);
      9'd243: return exponent_op(OP_EXPINIT, EC_BLIND, SIZE_ONE, 1'b0);
      9'd244: return exponent_op(OP_EXPLOAD, EC_BLIND, SIZE_ONE, 1'b0);
      9'd245: return loop(COUNT_IMM, 8'd64, SIZE_ONE, EC_BLINDING_END);
      9'd246: return field_double(ACC, ACC);
      9'd247: return ladder_step(1'b1);
      9'd248: return field_add(ACC, R0_X, EC_ALL_ONES, ACC);
      9'd249: return ladder_step(1'b0);
      9'd250: return field_add(ACC, SCALAR, EC_ALL_ONES, SCALAR);
      9'd251: return RET;

      // Montgomery ladder R0 = SCALAR (BASE_X, BASE_Y)
      // R0 = O and R1 = the base point
      9'd252: return field_copy(EC_ZERO, R0_X);
      9'd253: return field_copy(EC_ONE_P, R0_Y);
      9'd254: return field_copy(EC_ZERO, R0_Z);
      9'd255: return field_copy(BASE_X, R1_X);
      9'd256: return field_copy(BASE_Y, R1_Y);
      9'd257: return field_copy(EC_ONE_P, R1_Z);

      // One add and one double per scalar bit
      9'd258: return exponent_op(OP_EXPINIT, SCALAR, SIZE_HALF_LAZY, 1'b0);
      9'd259: return loop(COUNT_SIZE, 8'd0, SIZE_HALF_LAZY, EC_LADDER_END);
      9'd260: return exponent_op(OP_EXPLOAD, SCALAR, SIZE_ONE, 1'b0);
      9'd261: return loop(COUNT_IMM, 8'd64, SIZE_ONE, EC_LADDER_END);
      9'd262: return ladder_step(1'b1);
      9'd263: return call(EC_POINT_ADD);
      9'd264: return call(EC_POINT_DOUBLE);
      9'd265: return ladder_step(1'b0);
      9'd266: return RET;

      // Complete addition R1 = R0 + R1 for a = -3 (Renes, Costello, Batina, Algorithm 4).
      // Sums of the inputs come first, so that the products run two at a time.
      9'd267: return field_add(R0_X, R0_Y, EC_P, T3);
      9'd268: return field_add(R1_X, R1_Y, EC_P, T6);
      9'd269: return field_add(R0_Y, R0_Z, EC_P, T4);
      9'd270: return field_add(R1_Y, R1_Z, EC_P, T7);
      9'd271: return field_add(R0_X, R0_Z, EC_P, X3);
      9'd272: return field_add(R1_X, R1_Z, EC_P, T8);
      9'd273: return product(R0_X, R1_X, EC_P, SCRATCH);
      9'd274: return product_b(R0_Y, R1_Y);
      9'd275: return reduce(EC_P, T0);
      9'd276: return reduce_b(T9);
      9'd277: return product(R0_Z, R1_Z, EC_P, SCRATCH);
      9'd278: return product_b(T3, T6);
      9'd279: return reduce(EC_P, T10);
      9'd280: return reduce_b(T3);
      9'd281: return product(T4, T7, EC_P, SCRATCH);
      9'd282: return product_b(T8, X3);
      9'd283: return reduce(EC_P, T6);
      9'd284: return reduce_b(Y3);
      9'd285: return field_add(T0, T9, EC_P, T7);
      9'd286: return field_sub(T3, T7, EC_P, T3);
      9'd287: return field_add(T9, T10, EC_P, T5);
      9'd288: return field_sub(T6, T5, EC_P, T8);
      9'd289: return field_add(T0, T10, EC_P, T7);
      9'd290: return field_sub(Y3, T7, EC_P, Y3);
      9'd291: return product(T10, EC_B_M, EC_P, SCRATCH);
      9'd292: return product_b(EC_B_M, Y3);
      9'd293: return reduce(EC_P, T7);
      9'd294: return reduce_b(T5);
      9'd295: return field_sub(Y3, T7, EC_P, X3);
      9'd296: return field_add(X3, X3, EC_P, T7);
      9'd297: return field_add(X3, T7, EC_P, X3);
      9'd298: return field_sub(T9, X3, EC_P, T11);
      9'd299: return field_add(T9, X3, EC_P, X3);
      9'd300: return field_add(T10, T10, EC_P, T1);
      9'd301: return field_add(T1, T10, EC_P, T10);
      9'd302: return field_sub(T5, T10, EC_P, T7);
      9'd303: return field_sub(T7, T0, EC_P, Y3);
      9'd304: return field_add(Y3, Y3, EC_P, T7);
      9'd305: return field_add(T7, Y3, EC_P, T12);
      9'd306: return field_add(T0, T0, EC_P, T6);
      9'd307: return field_add(T6, T0, EC_P, T0);
      9'd308: return field_sub(T0, T10, EC_P, T0);
      9'd309: return product(T12, T8, EC_P, SCRATCH);
      9'd310: return product_b(T12, T0);
      9'd311: return reduce(EC_P, T6);
      9'd312: return reduce_b(T7);
      9'd313: return product(X3, T11, EC_P, SCRATCH);
      9'd314: return product_b(T3, X3);
      9'd315: return reduce(EC_P, Y3);
      9'd316: return reduce_b(T1);
      9'd317: return product(T8, T11, EC_P, SCRATCH);
      9'd318: return product_b(T3, T0);
      9'd319: return reduce(EC_P, Z3);
      9'd320: return reduce_b(T9);
      9'd321: return field_add(Y3, T7, EC_P, R1_Y);
      9'd322: return field_sub(T1, T6, EC_P, R1_X);
      9'd323: return field_add(Z3, T9, EC_P, R1_Z);
      9'd324: return RET;

      // Complete doubling R0 = 2 R0 (Algorithm 6), its products paired in the same way
      9'd325: return product(R0_X, R0_X, EC_P, SCRATCH);
      9'd326: return product_b(R0_Y, R0_Y);
      9'd327: return reduce(EC_P, T0);
      9'd328: return reduce_b(T6);
      9'd329: return product(R0_Z, R0_Z, EC_P, SCRATCH);
      9'd330: return product_b(R0_X, R0_Y);
      9'd331: return reduce(EC_P, T10);
      9'd332: return reduce_b(T3);
      9'd333: return product(R0_X, R0_Z, EC_P, SCRATCH);
      9'd334: return product_b(R0_Z, R0_Y);
      9'd335: return reduce(EC_P, Z3);
      9'd336: return reduce_b(T5);
      9'd337: return field_add(T3, T3, EC_P, T3);
      9'd338: return field_add(Z3, Z3, EC_P, T7);
      9'd339: return field_add(T5, T5, EC_P, T5);
      9'd340: return product(T10, EC_B_M, EC_P, SCRATCH);
      9'd341: return product_b(EC_B_M, T7);
      9'd342: return reduce(EC_P, Y3);
      9'd343: return reduce_b(T8);
      9'd344: return field_sub(Y3, T7, EC_P, Y3);
      9'd345: return field_add(Y3, Y3, EC_P, T7);
      9'd346: return field_add(T7, Y3, EC_P, Y3);
      9'd347: return field_sub(T6, Y3, EC_P, X3);
      9'd348: return field_add(T6, Y3, EC_P, T11);
      9'd349: return field_add(T10, T10, EC_P, T7);
      9'd350: return field_add(T10, T7, EC_P, T10);
      9'd351: return field_sub(T8, T10, EC_P, T7);
      9'd352: return field_sub(T7, T0, EC_P, T7);
      9'd353: return field_add(T7, T7, EC_P, T1);
      9'd354: return field_add(T7, T1, EC_P, T12);
      9'd355: return field_add(T0, T0, EC_P, T9);
      9'd356: return field_add(T9, T0, EC_P, T0);
      9'd357: return field_sub(T0, T10, EC_P, T0);
      9'd358: return product(X3, T11, EC_P, SCRATCH);
      9'd359: return product_b(T3, X3);
      9'd360: return reduce(EC_P, Y3);
      9'd361: return reduce_b(X3);
      9'd362: return product(T0, T12, EC_P, SCRATCH);
      9'd363: return product_b(T12, T5);
      9'd364: return reduce(EC_P, T7);
      9'd365: return reduce_b(T8);
      9'd366: return product(T5, T6, EC_P, SCRATCH);
      9'd367: return reduce(EC_P, T1);
      9'd368: return field_add(Y3, T7, EC_P, R0_Y);
      9'd369: return field_sub(X3, T8, EC_P, R0_X);
      9'd370: return field_add(T1, T1, EC_P, T1);
      9'd371: return field_add(T1, T1, EC_P, R0_Z);
      9'd372: return RET;

      // ECDSA sign
      9'd373: return call(EC_SETUP);
      9'd374: return call(EC_CHECK_SCALAR);

      // Nonce k = c mod n, kept in V0
      9'd375: return product(EC_NONCE, EC_R2N, EC_N, SCRATCH);
      9'd376: return product(SCRATCH, EC_ONE, EC_N, T0);
      9'd377: return field_add(T0, EC_ZERO, EC_N, SCALAR);
      9'd378: return field_compare(SCALAR, EC_ZERO);
      9'd379: return branch(COND_EQUAL, EC_FAULT);
      9'd380: return field_copy(SCALAR, NONCE);

      // r = x(k G) mod n
      9'd381: return call(EC_BLINDING);
      9'd382: return field_copy(EC_GX_M, BASE_X);
      9'd383: return field_copy(EC_GY_M, BASE_Y);
      9'd384: return call(EC_LADDER);
      9'd385: return call(EC_TO_AFFINE);
      9'd386: return product(AFFINE_X, EC_ONE, EC_P, SCRATCH);
      9'd387: return reduce(EC_P, T0);
      9'd388: return field_add(T0, EC_ZERO, EC_N, SIGNATURE_R);
      9'd389: return field_compare(SIGNATURE_R, EC_ZERO);
      9'd390: return branch(COND_EQUAL, EC_FAULT);

      // s = k^-1 (e + r d) mod n
      9'd391: return product(EC_IN0, EC_R2N, EC_N, SCRATCH);
      9'd392: return reduce(EC_N, T0);
      9'd393: return product(SIGNATURE_R, EC_R2N, EC_N, SCRATCH);
      9'd394: return reduce(EC_N, T1);
      9'd395: return product(EC_D, EC_R2N, EC_N, SCRATCH);
      9'd396: return reduce(EC_N, T2);
      9'd397: return product(T1, T2, EC_N, SCRATCH);
      9'd398: return reduce(EC_N, T3);
      9'd399: return field_add(T3, T0, EC_N, T3);
      9'd400: return product(NONCE, EC_R2N, EC_N, SCRATCH);
      9'd401: return reduce(EC_N, INVERSE_INPUT);
      9'd402: return call(EC_INVERT_N);
      9'd403: return product(ACC, T3, EC_N, SCRATCH);
      9'd404: return product(SCRATCH, EC_ONE, EC_N, T4);
      9'd405: return field_add(T4, EC_ZERO, EC_N, SIGNATURE_S);
      9'd406: return field_compare(SIGNATURE_S, EC_ZERO);
      9'd407: return branch(COND_EQUAL, EC_FAULT);
      9'd408: return field_copy(SIGNATURE_R, OUT_HIGH);
      9'd409: return field_copy(SIGNATURE_S, OUT_LOW);
      9'd410: return halt(HALT_OK);

      // ECDSA verify
      9'd411: return call(EC_SETUP);
      9'd412: return field_copy(EC_QX, POINT_X);
      9'd413: return field_copy(EC_QY, POINT_Y);
      9'd414: return call(EC_CHECK_POINT);
      9'd415: return field_copy(AFFINE_X, Q_X_M);
      9'd416: return field_copy(AFFINE_Y, Q_Y_M);

      // r and s in [1, n - 1]
      9'd417: return field_compare(EC_IN1, EC_ZERO);
      9'd418: return branch(COND_EQUAL, EC_INVALID);
      9'd419: return field_compare(EC_IN1, EC_N);
      9'd420: return branch(COND_NOT_LESS, EC_INVALID);
      9'd421: return field_compare(EC_IN2, EC_ZERO);
      9'd422: return branch(COND_EQUAL, EC_INVALID);
      9'd423: return field_compare(EC_IN2, EC_N);
      9'd424: return branch(COND_NOT_LESS, EC_INVALID);

      // u1 = e w and u2 = r w with w = s^-1
      9'd425: return product(EC_IN2, EC_R2N, EC_N, SCRATCH);
      9'd426: return reduce(EC_N, INVERSE_INPUT);
      9'd427: return call(EC_INVERT_N);
      9'd428: return product(EC_IN0, EC_R2N, EC_N, SCRATCH);
      9'd429: return reduce(EC_N, T0);
      9'd430: return product(T0, ACC, EC_N, SCRATCH);
      9'd431: return product(SCRATCH, EC_ONE, EC_N, T1);
      9'd432: return field_add(T1, EC_ZERO, EC_N, U1);
      9'd433: return product(EC_IN1, EC_R2N, EC_N, SCRATCH);
      9'd434: return reduce(EC_N, T0);
      9'd435: return product(T0, ACC, EC_N, SCRATCH);
      9'd436: return product(SCRATCH, EC_ONE, EC_N, T1);
      9'd437: return field_add(T1, EC_ZERO, EC_N, U2);

      // u1 G + u2 Q
      9'd438: return field_copy(EC_GX_M, BASE_X);
      9'd439: return field_copy(EC_GY_M, BASE_Y);
      9'd440: return field_copy(U1, SCALAR);
      9'd441: return call(EC_LADDER);
      9'd442: return field_copy(R0_X, SAVE_X);
      9'd443: return field_copy(R0_Y, SAVE_Y);
      9'd444: return field_copy(R0_Z, SAVE_Z);
      9'd445: return field_copy(Q_X_M, BASE_X);
      9'd446: return field_copy(Q_Y_M, BASE_Y);
      9'd447: return field_copy(U2, SCALAR);
      9'd448: return call(EC_LADDER);
      9'd449: return field_copy(SAVE_X, R1_X);
      9'd450: return field_copy(SAVE_Y, R1_Y);
      9'd451: return field_copy(SAVE_Z, R1_Z);
      9'd452: return call(EC_POINT_ADD);
      9'd453: return field_copy(R1_X, R0_X);
      9'd454: return field_copy(R1_Y, R0_Y);
      9'd455: return field_copy(R1_Z, R0_Z);
      9'd456: return field_compare(R0_Z, EC_ZERO);
      9'd457: return branch(COND_EQUAL, EC_INVALID);
      9'd458: return call(EC_TO_AFFINE);

      // Accept when x mod n equals r
      9'd459: return product(AFFINE_X, EC_ONE, EC_P, SCRATCH);
      9'd460: return reduce(EC_P, T0);
      9'd461: return field_add(T0, EC_ZERO, EC_N, T1);
      9'd462: return field_compare(T1, EC_IN1);
      9'd463: return branch(COND_NOT_EQUAL, EC_INVALID);
      9'd464: return halt(HALT_OK);

      // ECDH key generation
      9'd465: return call(EC_SETUP);
      9'd466: return call(EC_CHECK_SCALAR);
      9'd467: return field_copy(EC_D, SCALAR);
      9'd468: return call(EC_BLINDING);
      9'd469: return field_copy(EC_GX_M, BASE_X);
      9'd470: return field_copy(EC_GY_M, BASE_Y);
      9'd471: return call(EC_LADDER);
      9'd472: return call(EC_TO_AFFINE);
      9'd473: return product(AFFINE_X, EC_ONE, EC_P, SCRATCH);
      9'd474: return reduce(EC_P, OUT_HIGH);
      9'd475: return product(AFFINE_Y, EC_ONE, EC_P, SCRATCH);
      9'd476: return reduce(EC_P, OUT_LOW);
      9'd477: return halt(HALT_OK);

      // ECDH shared secret
      9'd478:  return call(EC_SETUP);
      9'd479:  return call(EC_CHECK_SCALAR);
      9'd480:  return field_copy(EC_IN0, POINT_X);
      9'd481:  return field_copy(EC_IN1, POINT_Y);
      9'd482:  return call(EC_CHECK_POINT);
      9'd483:  return field_copy(AFFINE_X, BASE_X);
      9'd484:  return field_copy(AFFINE_Y, BASE_Y);
      9'd485:  return field_copy(EC_D, SCALAR);
      9'd486:  return call(EC_BLINDING);
      9'd487:  return call(EC_LADDER);
      9'd488:  return call(EC_TO_AFFINE);
      9'd489:  return product(AFFINE_X, EC_ONE, EC_P, SCRATCH);
      9'd490:  return reduce(EC_P, OUT_LOW);
      9'd491:  return halt(HALT_OK);
      default: return halt(HALT_FAULT);
    endcase
  endfunction

  function automatic instr_t ucode_rom(input logic [PC_W-1:0] pc);
    case (pc)
      // RSA private operation by CRT, then the public-exponent check of the result.
      // Input below the modulus
      9'd0: return adder(OP_CMP, INPUT, MODULUS, MODULUS, TEMP_A, SIZE_FULL);
      9'd1: return branch(COND_NOT_LESS, CRT_MALFORMED);
      9'd2: return constant(8'd1, ONE, SIZE_FULL_LAZY);
      9'd3: return constant(8'd1, ONE_SIDE1, SIZE_HALF_LAZY);

      // Table of c^k R mod p, and X = R
      9'd4: return mul(INPUT, PRIME_R2, PRIME, TEMP_A, SIZE_FULL_WIDE, SIZE_HALF_LAZY, 1'b1);
      9'd5:
      return mul(TEMP_A, PRIME_R2, PRIME, table_entry(1), SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      9'd6: return mul(ONE, PRIME_R2, PRIME, table_entry(0), SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      9'd7: return table_step(2);
      9'd8: return table_step(3);
      9'd9: return table_step(4);
      9'd10: return table_step(5);
      9'd11: return table_step(6);
      9'd12: return table_step(7);
      9'd13: return table_step(8);
      9'd14: return table_step(9);
      9'd15: return table_step(10);
      9'd16: return table_step(11);
      9'd17: return table_step(12);
      9'd18: return table_step(13);
      9'd19: return table_step(14);
      9'd20: return table_step(15);
      9'd21: return copy(table_entry(0), SIZE_HALF_LAZY, X0, SIZE_HALF_LAZY);
      9'd22: return copy(TABLE_ONE_SIDE1, SIZE_HALF_LAZY, X0_SIDE1, SIZE_HALF_LAZY);

      // Fixed 4-bit windows over every exponent word, two windows a pass
      9'd23: return exponent_op(OP_EXPINIT, EXPONENT, SIZE_HALF, 1'b1);
      9'd24: return loop(COUNT_SIZE, 8'd0, SIZE_HALF, CRT_WINDOW_END);
      9'd25: return exponent_op(OP_EXPLOAD, EXPONENT, SIZE_HALF, 1'b1);
      9'd26: return loop(COUNT_IMM, 8'd8, SIZE_HALF, CRT_WINDOW_END);
      9'd27: return square(X0, X1);
      9'd28: return square(X1, X0);
      9'd29: return square(X0, X1);
      9'd30: return square(X1, X0);
      9'd31: return mul_window(X0, PRIME, X1, SIZE_HALF_LAZY);
      9'd32: return square(X1, X0);
      9'd33: return square(X0, X1);
      9'd34: return square(X1, X0);
      9'd35: return square(X0, X1);
      9'd36: return mul_window(X1, PRIME, X0, SIZE_HALF_LAZY);

      // Out of the Montgomery domain: m1 and m2, at most p and q
      9'd37: return mul(X0, ONE, PRIME, HALF_RESULT, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);

      // h = (m1 - m2) qInv mod p, brought below p
      9'd38:
      return mul(Q_HALF_RESULT, PRIME_R2, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      9'd39: return mul(TEMP_A, ONE, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      9'd40: return adder(OP_MODSUB, HALF_RESULT, TEMP_B, PRIME, TEMP_A, SIZE_HALF_LAZY);
      9'd41: return mul(TEMP_A, Q_INVERSE, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      9'd42: return mul(TEMP_B, PRIME_R2, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      9'd43: return mul(TEMP_A, PRIME_R2, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      9'd44: return mul(TEMP_B, ONE, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);

      // m = m2 + h q, which is below n. The product of h below p and q R_f below 2n is h q
      // exactly, because it is below n + 1 and only h = 0 makes it a multiple of n.
      9'd45: return copy(TEMP_A, SIZE_HALF_LAZY, TEMP_C, SIZE_FULL_LAZY);
      9'd46: return mul(Q_PRIME, MODULUS_R2, MODULUS, TEMP_A, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      9'd47: return mul(TEMP_C, TEMP_A, MODULUS, TEMP_B, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      9'd48: return copy(Q_HALF_RESULT, SIZE_HALF_LAZY, TEMP_C, SIZE_FULL_LAZY);
      9'd49: return adder(OP_MODADD, TEMP_B, TEMP_C, MODULUS, RESULT, SIZE_FULL_LAZY);

      // Check: RESULT^e must give the input back mod p and mod q, on both lanes at the half
      // size, which is four times faster than at the full size on one lane. RESULT mod p is
      // formed from a copy zero-extended to the wide product's rows.
      9'd50: return copy(RESULT, SIZE_FULL_LAZY, TEMP_A, SIZE_FULL_WIDE);
      9'd51: return copy(RESULT, SIZE_FULL_LAZY, TEMP_A_SIDE1, SIZE_FULL_WIDE);
      9'd52: return mul(TEMP_A, PRIME_R2, PRIME, TEMP_B, SIZE_FULL_WIDE, SIZE_HALF_LAZY, 1'b1);
      9'd53: return branch(COND_ALWAYS, CRT_CHECK_POWER);
      9'd54: return halt(HALT_MALFORMED);
      9'd55: return halt(HALT_FAULT);

      // RSA public operation: RESULT = INPUT^e mod n
      9'd56: return adder(OP_CMP, INPUT, MODULUS, MODULUS, TEMP_A, SIZE_FULL);
      9'd57: return branch(COND_NOT_LESS, CRT_MALFORMED);
      9'd58: return constant(8'd1, ONE, SIZE_FULL_LAZY);
      9'd59: return copy(INPUT, SIZE_FULL, RESULT, SIZE_FULL_LAZY);
      9'd60: return call(POWER_PUBLIC);
      9'd61: return copy(X1, SIZE_FULL_LAZY, RESULT, SIZE_FULL_LAZY);
      9'd62: return halt(HALT_OK);

      // X1 = RESULT^e mod n by square and multiply over the public exponent
      9'd63:
      return mul(RESULT, MODULUS_R2, MODULUS, BASE_MONT, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      9'd64: return exponent_op(OP_EXPINIT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd65: return exponent_op(OP_EXPLOAD, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd66: return exponent_op(OP_EXPNORM, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd67: return copy(BASE_MONT, SIZE_FULL_LAZY, X0, SIZE_FULL_LAZY);
      9'd68: return loop(COUNT_EXP_BITS, 8'd0, SIZE_ONE, POWER_END);
      9'd69: return sqr(X0, MODULUS, X1, SIZE_FULL_LAZY, 1'b0);
      9'd70: return branch(COND_EXP_CLEAR, POWER_SKIP);
      9'd71: return mul(X1, BASE_MONT, MODULUS, X0, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      9'd72: return branch(COND_ALWAYS, POWER_END);
      9'd73: return copy(X1, SIZE_FULL_LAZY, X0, SIZE_FULL_LAZY);
      9'd74: return exponent_op(OP_EXPSHIFT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd75: return mul(X0, ONE, MODULUS, X1, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      9'd76: return RET;

      // The end of the check's compares. A fault found on side 0 still compares side 1 and
      // takes as many steps, so the time does not depend on the result.
      9'd138: return adder(OP_CMP, TEMP_C_SIDE1, ONE_SIDE1, Q_PRIME, TEMP_B_SIDE1, SIZE_HALF_LAZY);
      9'd139: return branch(COND_ALWAYS, CRT_FAULT);
      9'd154: return adder(OP_MODSUB, TEMP_B_SIDE1, Q_PRIME, Q_PRIME, TEMP_C_SIDE1, SIZE_HALF_LAZY);
      9'd155: return adder(OP_CMP, TEMP_C, ONE, PRIME, TEMP_B, SIZE_HALF_LAZY);
      9'd156: return branch(COND_NOT_LESS, CRT_CHECK_FAULT_P);
      9'd157: return adder(OP_CMP, TEMP_C_SIDE1, ONE_SIDE1, Q_PRIME, TEMP_B_SIDE1, SIZE_HALF_LAZY);
      9'd158: return branch(COND_NOT_LESS, CRT_FAULT);
      9'd159: return halt(HALT_OK);

      // The check's power on both sides: X1 = RESULT^e mod p, at most p. The product with
      // BASE_MONT names X1 as B, so that it chains on the squaring before it.
      9'd492: return mul(TEMP_B, PRIME_R2, PRIME, BASE_MONT, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      9'd493: return exponent_op(OP_EXPINIT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd494: return exponent_op(OP_EXPLOAD, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd495: return exponent_op(OP_EXPNORM, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd496: return copy(BASE_MONT, SIZE_HALF_LAZY, X0, SIZE_HALF_LAZY);
      9'd497: return copy(BASE_MONT_SIDE1, SIZE_HALF_LAZY, X0_SIDE1, SIZE_HALF_LAZY);
      9'd498: return loop(COUNT_EXP_BITS, 8'd0, SIZE_ONE, CRT_CHECK_END);
      9'd499: return square(X0, X1);
      9'd500: return branch(COND_EXP_CLEAR, CRT_CHECK_SKIP);
      9'd501: return mul(BASE_MONT, X1, PRIME, X0, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      9'd502: return branch(COND_ALWAYS, CRT_CHECK_END);
      9'd503: return copy(X1, SIZE_HALF_LAZY, X0, SIZE_HALF_LAZY);
      9'd504: return copy(X1_SIDE1, SIZE_HALF_LAZY, X0_SIDE1, SIZE_HALF_LAZY);
      9'd505: return exponent_op(OP_EXPSHIFT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      9'd506: return mul(X0, ONE, PRIME, X1, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);

      // Input mod p, at most p. Two values of at most p agree mod p when their difference
      // mod p is 0 or p, and subtracting p once more makes both of those 0.
      9'd507: return mul(INPUT, PRIME_R2, PRIME, TEMP_A, SIZE_FULL_WIDE, SIZE_HALF_LAZY, 1'b1);
      9'd508: return adder(OP_MODSUB, X1, TEMP_A, PRIME, TEMP_B, SIZE_HALF_LAZY);
      9'd509: return adder(OP_MODSUB, TEMP_B, PRIME, PRIME, TEMP_C, SIZE_HALF_LAZY);
      9'd510:
      return adder(OP_MODSUB, X1_SIDE1, TEMP_A_SIDE1, Q_PRIME, TEMP_B_SIDE1, SIZE_HALF_LAZY);
      9'd511: return branch(COND_ALWAYS, CRT_CHECK_COMPARE);

      // One Montgomery product on both sides, for the multiplier tests:
      // X1 = X0 * TEMP_A * 2^(-64 rows) mod PRIME
      9'd78: return mul(X0, TEMP_A, PRIME, X1, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      9'd79: return halt(HALT_OK);

      default: begin
        if (pc >= EC_MALFORMED) begin
          return ecc_rom(pc);
        end
        return test_rom(pc);
      end
    endcase
  endfunction

endpackage
