// PKA microcode routines
package arr_pka_ucode_pkg;

  import arr_pka_pkg::*;

  // Banks
  localparam bank_t TABLE0 = '{side: 1'b0, kind: KIND_TABLE};
  localparam bank_t MODULUS0 = '{side: 1'b0, kind: KIND_MODULUS};
  localparam bank_t MODULUS1 = '{side: 1'b1, kind: KIND_MODULUS};
  localparam bank_t WORK0 = '{side: 1'b0, kind: KIND_WORK};
  localparam bank_t WORK1 = '{side: 1'b1, kind: KIND_WORK};
  localparam bank_t FACTOR0 = '{side: 1'b0, kind: KIND_FACTOR};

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

  // Working values
  localparam operand_t X0 = '{bank: WORK0, slot: 4'd0};
  localparam operand_t X1 = '{bank: WORK0, slot: 4'd1};
  localparam operand_t HALF_RESULT = '{bank: WORK0, slot: 4'd2};
  localparam operand_t Q_HALF_RESULT = '{bank: WORK1, slot: 4'd2};
  localparam operand_t TEMP_A = '{bank: WORK0, slot: 4'd3};
  localparam operand_t TEMP_B = '{bank: WORK0, slot: 4'd4};
  localparam operand_t RESULT = '{bank: WORK0, slot: 4'd5};
  localparam operand_t BASE_MONT = '{bank: WORK0, slot: 4'd6};
  localparam operand_t TEMP_C = '{bank: WORK0, slot: 4'd7};
  localparam operand_t COUNTER = '{bank: WORK0, slot: 4'd8};
  localparam operand_t TEMP_D = '{bank: WORK0, slot: 4'd9};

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

  // Half-size products of the CRT exponentiation, on both sides
  function automatic instr_t square(input operand_t x, input operand_t d);
    return mul(x, x, '{bank: MODULUS0, slot: 4'd0}, d, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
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

  // Routine entries and labels
  localparam logic [PC_W-1:0] RSA_CRT = 8'd0;
  localparam logic [PC_W-1:0] CRT_WINDOW_END = 8'd35;
  localparam logic [PC_W-1:0] CRT_MALFORMED = 8'd55;
  localparam logic [PC_W-1:0] CRT_FAULT = 8'd56;
  localparam logic [PC_W-1:0] RSA_PUBLIC = 8'd57;
  localparam logic [PC_W-1:0] POWER_PUBLIC = 8'd64;
  localparam logic [PC_W-1:0] POWER_SKIP = 8'd74;
  localparam logic [PC_W-1:0] POWER_END = 8'd75;
  localparam logic [PC_W-1:0] MODMUL = 8'd78;
  localparam logic [PC_W-1:0] TEST_FLOW = 8'd80;
  localparam logic [PC_W-1:0] TEST_ADD_TWO = 8'd114;
  localparam logic [PC_W-1:0] TEST_LOOP_SUB = 8'd117;
  localparam logic [PC_W-1:0] TEST_CALL_DEEP = 8'd120;
  localparam logic [PC_W-1:0] TEST_LOOP_OVERFLOW = 8'd131;
  localparam logic [PC_W-1:0] TEST_CALL_OVERFLOW = 8'd136;
  localparam logic [PC_W-1:0] TEST_RETURN_EMPTY = 8'd137;
  localparam logic [PC_W-1:0] TEST_ADDER = 8'd140;

  // Test counter step: COUNTER = COUNTER + 1 mod PRIME, one word
  localparam instr_t COUNT = adder(OP_MODADD, COUNTER, ONE, PRIME, COUNTER, SIZE_ONE);

  function automatic instr_t test_rom(input logic [PC_W-1:0] pc);
    case (pc)
      // Loops, calls and branches, each adding a known count to COUNTER (45 in all)
      8'd80: return constant(8'd0, COUNTER, SIZE_ONE);
      8'd81: return constant(8'd1, ONE, SIZE_ONE);
      8'd82: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 8'd83);
      8'd83: return COUNT;
      8'd84: return loop(COUNT_IMM, 8'd0, SIZE_ONE, 8'd85);
      8'd85: return COUNT;
      8'd86: return loop(COUNT_IMM, 8'd1, SIZE_ONE, 8'd87);
      8'd87: return COUNT;

      // Nested loops sharing an end, then with their own ends
      8'd88: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd90);
      8'd89: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 8'd90);
      8'd90: return COUNT;
      8'd91: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd95);
      8'd92: return COUNT;
      8'd93: return loop(COUNT_IMM, 8'd3, SIZE_ONE, 8'd94);
      8'd94: return COUNT;
      8'd95: return COUNT;

      // Calls from a loop body, a loop inside a called routine, calls four deep
      8'd96:  return loop(COUNT_IMM, 8'd3, SIZE_ONE, 8'd98);
      8'd97:  return call(TEST_ADD_TWO);
      8'd98:  return COUNT;
      8'd99:  return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd101);
      8'd100: return call(TEST_LOOP_SUB);
      8'd101: return COUNT;
      8'd102: return call(TEST_CALL_DEEP);

      // Branches on the compare flags
      8'd103: return adder(OP_CMP, COUNTER, COUNTER, PRIME, TEMP_A, SIZE_ONE);
      8'd104: return branch(COND_NOT_EQUAL, 8'd106);
      8'd105: return COUNT;
      8'd106: return branch(COND_EQUAL, 8'd108);
      8'd107: return COUNT;
      8'd108: return adder(OP_CMP, ONE, COUNTER, PRIME, TEMP_A, SIZE_ONE);
      8'd109: return branch(COND_NOT_LESS, 8'd111);
      8'd110: return COUNT;
      8'd111: return branch(COND_LESS, 8'd113);
      8'd112: return COUNT;
      8'd113: return halt(HALT_OK);

      8'd114: return COUNT;
      8'd115: return COUNT;
      8'd116: return RET;

      8'd117: return loop(COUNT_IMM, 8'd4, SIZE_ONE, 8'd118);
      8'd118: return COUNT;
      8'd119: return RET;

      8'd120: return COUNT;
      8'd121: return call(8'd123);
      8'd122: return RET;
      8'd123: return COUNT;
      8'd124: return call(8'd126);
      8'd125: return RET;
      8'd126: return COUNT;
      8'd127: return call(8'd129);
      8'd128: return RET;
      8'd129: return COUNT;
      8'd130: return RET;

      // Stack limits: each of these must stop with an error
      8'd131: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd134);
      8'd132: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd134);
      8'd133: return loop(COUNT_IMM, 8'd2, SIZE_ONE, 8'd134);
      8'd134: return COUNT;
      8'd135: return halt(HALT_OK);
      8'd136: return call(TEST_CALL_OVERFLOW);
      8'd137: return RET;

      // Adder and shifter on X0 and X1 below PRIME; the status tells whether X0 < X1
      8'd140:  return adder(OP_MODADD, X0, X1, PRIME, TEMP_A, SIZE_HALF);
      8'd141:  return adder(OP_MODSUB, X0, X1, PRIME, TEMP_B, SIZE_HALF);
      8'd142:  return adder(OP_SHL1, X0, X0, X0, TEMP_C, SIZE_HALF);
      8'd143:  return adder(OP_SHR1, X0, X0, X0, TEMP_D, SIZE_HALF);
      8'd144:  return adder(OP_CMP, X0, X1, PRIME, TEMP_A, SIZE_HALF);
      8'd145:  return branch(COND_LESS, 8'd147);
      8'd146:  return halt(HALT_OK);
      8'd147:  return halt(HALT_MALFORMED);
      default: return halt(HALT_FAULT);
    endcase
  endfunction

  function automatic instr_t ucode_rom(input logic [PC_W-1:0] pc);
    case (pc)
      // RSA private operation by CRT, then the public-exponent check of the result.
      // Input below the modulus
      8'd0: return adder(OP_CMP, INPUT, MODULUS, MODULUS, TEMP_A, SIZE_FULL);
      8'd1: return branch(COND_NOT_LESS, CRT_MALFORMED);
      8'd2: return constant(8'd1, ONE, SIZE_FULL_LAZY);
      8'd3: return constant(8'd1, ONE_SIDE1, SIZE_HALF_LAZY);

      // Table of c^k R mod p, and X = R
      8'd4: return mul(INPUT, PRIME_R2, PRIME, TEMP_A, SIZE_FULL_WIDE, SIZE_HALF_LAZY, 1'b1);
      8'd5:
      return mul(TEMP_A, PRIME_R2, PRIME, table_entry(1), SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      8'd6: return mul(ONE, PRIME_R2, PRIME, table_entry(0), SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      8'd7: return table_step(2);
      8'd8: return table_step(3);
      8'd9: return table_step(4);
      8'd10: return table_step(5);
      8'd11: return table_step(6);
      8'd12: return table_step(7);
      8'd13: return table_step(8);
      8'd14: return table_step(9);
      8'd15: return table_step(10);
      8'd16: return table_step(11);
      8'd17: return table_step(12);
      8'd18: return table_step(13);
      8'd19: return table_step(14);
      8'd20: return table_step(15);
      8'd21: return square(table_entry(0), X0);

      // Fixed 4-bit windows over every exponent word, two windows a pass
      8'd22: return exponent_op(OP_EXPINIT, EXPONENT, SIZE_HALF, 1'b1);
      8'd23: return loop(COUNT_SIZE, 8'd0, SIZE_HALF, CRT_WINDOW_END);
      8'd24: return exponent_op(OP_EXPLOAD, EXPONENT, SIZE_HALF, 1'b1);
      8'd25: return loop(COUNT_IMM, 8'd8, SIZE_HALF, CRT_WINDOW_END);
      8'd26: return square(X0, X1);
      8'd27: return square(X1, X0);
      8'd28: return square(X0, X1);
      8'd29: return square(X1, X0);
      8'd30: return mul_window(X0, PRIME, X1, SIZE_HALF_LAZY);
      8'd31: return square(X1, X0);
      8'd32: return square(X0, X1);
      8'd33: return square(X1, X0);
      8'd34: return square(X0, X1);
      8'd35: return mul_window(X1, PRIME, X0, SIZE_HALF_LAZY);

      // Out of the Montgomery domain: m1 and m2, at most p and q
      8'd36: return mul(X0, ONE, PRIME, HALF_RESULT, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);

      // h = (m1 - m2) qInv mod p, brought below p
      8'd37:
      return mul(Q_HALF_RESULT, PRIME_R2, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      8'd38: return mul(TEMP_A, ONE, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      8'd39: return adder(OP_MODSUB, HALF_RESULT, TEMP_B, PRIME, TEMP_A, SIZE_HALF_LAZY);
      8'd40: return mul(TEMP_A, Q_INVERSE, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      8'd41: return mul(TEMP_B, PRIME_R2, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      8'd42: return mul(TEMP_A, PRIME_R2, PRIME, TEMP_B, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);
      8'd43: return mul(TEMP_B, ONE, PRIME, TEMP_A, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b0);

      // m = m2 + h q, which is below n
      8'd44: return copy(TEMP_A, SIZE_HALF_LAZY, TEMP_C, SIZE_FULL_LAZY);
      8'd45: return mul(TEMP_C, MODULUS_R2, MODULUS, TEMP_A, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd46: return mul(TEMP_A, MODULUS_R2, MODULUS, TEMP_B, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd47: return mul(TEMP_B, Q_PRIME, MODULUS, TEMP_A, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd48: return mul(TEMP_A, ONE, MODULUS, TEMP_B, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd49: return copy(Q_HALF_RESULT, SIZE_HALF_LAZY, TEMP_C, SIZE_FULL_LAZY);
      8'd50: return adder(OP_MODADD, TEMP_B, TEMP_C, MODULUS, RESULT, SIZE_FULL_LAZY);

      // Check: RESULT^e mod n must give the input back
      8'd51: return call(POWER_PUBLIC);
      8'd52: return adder(OP_CMP, X1, INPUT, MODULUS, TEMP_A, SIZE_FULL_LAZY);
      8'd53: return branch(COND_NOT_EQUAL, CRT_FAULT);
      8'd54: return halt(HALT_OK);
      8'd55: return halt(HALT_MALFORMED);
      8'd56: return halt(HALT_FAULT);

      // RSA public operation: RESULT = INPUT^e mod n
      8'd57: return adder(OP_CMP, INPUT, MODULUS, MODULUS, TEMP_A, SIZE_FULL);
      8'd58: return branch(COND_NOT_LESS, CRT_MALFORMED);
      8'd59: return constant(8'd1, ONE, SIZE_FULL_LAZY);
      8'd60: return copy(INPUT, SIZE_FULL, RESULT, SIZE_FULL_LAZY);
      8'd61: return call(POWER_PUBLIC);
      8'd62: return copy(X1, SIZE_FULL_LAZY, RESULT, SIZE_FULL_LAZY);
      8'd63: return halt(HALT_OK);

      // X1 = RESULT^e mod n by square and multiply over the public exponent
      8'd64:
      return mul(RESULT, MODULUS_R2, MODULUS, BASE_MONT, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd65: return exponent_op(OP_EXPINIT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      8'd66: return exponent_op(OP_EXPLOAD, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      8'd67: return exponent_op(OP_EXPNORM, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      8'd68: return copy(BASE_MONT, SIZE_FULL_LAZY, X0, SIZE_FULL_LAZY);
      8'd69: return loop(COUNT_EXP_BITS, 8'd0, SIZE_ONE, POWER_END);
      8'd70: return mul(X0, X0, MODULUS, X1, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd71: return branch(COND_EXP_CLEAR, POWER_SKIP);
      8'd72: return mul(X1, BASE_MONT, MODULUS, X0, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd73: return branch(COND_ALWAYS, POWER_END);
      8'd74: return copy(X1, SIZE_FULL_LAZY, X0, SIZE_FULL_LAZY);
      8'd75: return exponent_op(OP_EXPSHIFT, PUBLIC_EXPONENT, SIZE_ONE, 1'b0);
      8'd76: return mul(X0, ONE, MODULUS, X1, SIZE_FULL_LAZY, SIZE_FULL_LAZY, 1'b0);
      8'd77: return RET;

      // One Montgomery product on both sides, for the multiplier tests:
      // X1 = X0 * TEMP_A * 2^(-64 rows) mod PRIME
      8'd78: return mul(X0, TEMP_A, PRIME, X1, SIZE_HALF_LAZY, SIZE_HALF_LAZY, 1'b1);
      8'd79: return halt(HALT_OK);

      default: return test_rom(pc);
    endcase
  endfunction

endpackage
