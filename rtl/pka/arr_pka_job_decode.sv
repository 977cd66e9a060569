// PKA job decode and key record layouts.
// A job's operation, curve and size give its routine, operand sizes and transfer lengths, and
// whether the block supports it at all. The key record of each layout is a list of segments,
// and a segment names the bank and slot its words are written to. Both halves are plain
// combinational lookups that the job front end registers.
module arr_pka_job_decode
  import arr_pkg::*;
  import arr_pka_pkg::*;
(
    // The ring and addresses travel with the job but are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  pka_job_t           job,
    /* verilator lint_on UNUSEDSIGNAL */
    output job_plan_t          plan,
    input  key_layout_e        layout,
    input  logic         [3:0] segment_index,
    output key_segment_t       segment,
    output logic         [3:0] segment_count
);

  localparam bank_t MODULUS_SIDE0 = '{side: 1'b0, kind: KIND_MODULUS};
  localparam bank_t MODULUS_SIDE1 = '{side: 1'b1, kind: KIND_MODULUS};
  localparam bank_t FACTOR_SIDE0 = '{side: 1'b0, kind: KIND_FACTOR};
  localparam bank_t FACTOR_SIDE1 = '{side: 1'b1, kind: KIND_FACTOR};
  localparam logic [3:0] PRIVATE_SEGMENTS = 4'd13;
  localparam logic [3:0] PUBLIC_SEGMENTS = 4'd4;
  localparam logic [3:0] ECC_PRIVATE_SEGMENTS = 4'd1;
  localparam logic [3:0] ECC_PUBLIC_SEGMENTS = 4'd2;
  localparam logic [2:0] ECC_SLOT_SHIFT = 3'd5;
  localparam int unsigned P256_HALF_WORDS = 4;
  localparam int unsigned P384_HALF_WORDS = 6;
  localparam int unsigned COUNT_W = KEY_COUNT_W;

  // Operation and size checks
  logic rsa_supported;
  logic ecc_operation;
  logic ecc_supported;
  logic p384;
  logic [WORD_COUNT_W-1:0] rsa_half_words;
  logic [WORD_COUNT_W-1:0] ecc_words;
  logic [WORD_COUNT_W-1:0] half_words;

  assign rsa_half_words = WORD_COUNT_W'(job.size_bits[15:7]);
  assign rsa_supported = (job.operation == PKA_OP_RSA_PUBLIC
      || job.operation == PKA_OP_RSA_PRIVATE) && job.curve == '0 && job.size_bits[6:0] == '0
      && job.size_bits[15:7] >= 9'(RSA_MIN_HALF_WORDS)
      && job.size_bits[15:7] <= 9'(RSA_MAX_HALF_WORDS);

  assign ecc_operation = (job.operation == PKA_OP_ECDSA_SIGN)
      || (job.operation == PKA_OP_ECDSA_VERIFY) || (job.operation == PKA_OP_ECDH_KEYGEN)
      || (job.operation == PKA_OP_ECDH_SHARED);
  assign p384 = (job.curve == CURVE_P384);
  assign ecc_supported = ecc_operation
      && ((job.curve == CURVE_P256 && job.size_bits == 16'd256)
      || (job.curve == CURVE_P384 && job.size_bits == 16'd384));
  assign ecc_words = p384 ? WORD_COUNT_W'(P384_HALF_WORDS) : WORD_COUNT_W'(P256_HALF_WORDS);
  assign half_words = ecc_operation ? ecc_words : rsa_half_words;

  always_comb begin
    plan = '0;
    plan.supported = rsa_supported || ecc_supported;
    plan.ecc = ecc_operation;
    plan.p384 = p384;
    plan.half_words = half_words;
    plan.full_words = {half_words[WORD_COUNT_W-2:0], 1'b0};

    case (job.operation)
      PKA_OP_RSA_PRIVATE: plan.kind = JOB_RSA_PRIVATE;
      PKA_OP_ECDSA_SIGN: plan.kind = JOB_ECDSA_SIGN;
      PKA_OP_ECDSA_VERIFY: plan.kind = JOB_ECDSA_VERIFY;
      PKA_OP_ECDH_KEYGEN: plan.kind = JOB_ECDH_KEYGEN;
      PKA_OP_ECDH_SHARED: plan.kind = JOB_ECDH_SHARED;
      default: plan.kind = JOB_RSA_PUBLIC;
    endcase

    // Slots and table entries sized for the operands
    if (ecc_operation || half_words <= WORD_COUNT_W'(14)) begin
      plan.slot_shift = 3'd5;
    end else if (half_words <= WORD_COUNT_W'(30)) begin
      plan.slot_shift = 3'd6;
    end else begin
      plan.slot_shift = 3'd7;
    end
    if (ecc_operation) begin
      plan.table_shift = ECC_SLOT_SHIFT;
    end else if (half_words <= WORD_COUNT_W'(15)) begin
      plan.table_shift = 3'd4;
    end else if (half_words <= WORD_COUNT_W'(31)) begin
      plan.table_shift = 3'd5;
    end else begin
      plan.table_shift = 3'd6;
    end

    // Transfer sizes in words
    case (plan.kind)
      JOB_RSA_PRIVATE: begin
        plan.key_words = COUNT_W'(11) * COUNT_W'(half_words) + COUNT_W'(5);
        plan.input_words = plan.full_words;
        plan.output_words = plan.full_words;
        plan.random_count = 3'd0;
      end
      JOB_ECDSA_SIGN: begin
        plan.key_words = COUNT_W'(half_words) + COUNT_W'(1);
        plan.input_words = half_words;
        plan.output_words = plan.full_words;
        plan.random_count = p384 ? 3'd5 : 3'd4;
      end
      JOB_ECDSA_VERIFY: begin
        plan.key_words = COUNT_W'({half_words, 1'b0});
        plan.input_words = WORD_COUNT_W'(3) * half_words;
        plan.output_words = '0;
        plan.random_count = 3'd0;
      end
      JOB_ECDH_KEYGEN: begin
        plan.key_words = COUNT_W'(half_words) + COUNT_W'(1);
        plan.input_words = '0;
        plan.output_words = plan.full_words;
        plan.random_count = 3'd1;
      end
      JOB_ECDH_SHARED: begin
        plan.key_words = COUNT_W'(half_words) + COUNT_W'(1);
        plan.input_words = plan.full_words;
        plan.output_words = half_words;
        plan.random_count = 3'd1;
      end
      default: begin
        plan.key_words = COUNT_W'(4) * COUNT_W'(half_words) + COUNT_W'(2);
        plan.input_words = plan.full_words;
        plan.output_words = plan.full_words;
        plan.random_count = 3'd0;
      end
    endcase

    case (plan.kind)
      JOB_RSA_PRIVATE: plan.key_layout = LAYOUT_RSA_PRIVATE;
      JOB_ECDSA_VERIFY: plan.key_layout = LAYOUT_ECC_PUBLIC;
      JOB_ECDSA_SIGN, JOB_ECDH_KEYGEN, JOB_ECDH_SHARED: plan.key_layout = LAYOUT_ECC_PRIVATE;
      default: plan.key_layout = LAYOUT_RSA_PUBLIC;
    endcase
  end

  // Key record segments in record order; a modulus constant goes to the last word of its slot
  always_comb begin
    if (layout == LAYOUT_ECC_PRIVATE) begin
      segment = '{size: SIZE_HALF, bank: FACTOR_SIDE1, slot: 4'd0, last_word: 1'b0};
    end else if (layout == LAYOUT_ECC_PUBLIC) begin
      segment = '{
          size: SIZE_HALF,
          bank: FACTOR_SIDE1,
          slot: 4'(segment_index + 1'b1),
          last_word: 1'b0
      };
    end else if (layout == LAYOUT_RSA_PRIVATE) begin
      case (segment_index)
        4'd0: segment = '{size: SIZE_HALF, bank: MODULUS_SIDE0, slot: 4'd0, last_word: 1'b0};
        4'd1: segment = '{size: SIZE_HALF, bank: MODULUS_SIDE1, slot: 4'd0, last_word: 1'b0};
        4'd2: segment = '{size: SIZE_HALF, bank: MODULUS_SIDE0, slot: 4'd1, last_word: 1'b0};
        4'd3: segment = '{size: SIZE_HALF, bank: MODULUS_SIDE1, slot: 4'd1, last_word: 1'b0};
        4'd4: segment = '{size: SIZE_HALF, bank: FACTOR_SIDE0, slot: 4'd2, last_word: 1'b0};
        4'd5: segment = '{size: SIZE_FULL, bank: MODULUS_SIDE0, slot: 4'd3, last_word: 1'b0};
        4'd6: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE1, slot: 4'd3, last_word: 1'b0};
        4'd7: segment = '{size: SIZE_HALF, bank: FACTOR_SIDE0, slot: 4'd0, last_word: 1'b0};
        4'd8: segment = '{size: SIZE_HALF, bank: FACTOR_SIDE1, slot: 4'd0, last_word: 1'b0};
        4'd9: segment = '{size: SIZE_FULL, bank: FACTOR_SIDE0, slot: 4'd3, last_word: 1'b0};
        4'd10: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE0, slot: 4'd0, last_word: 1'b1};
        4'd11: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE1, slot: 4'd0, last_word: 1'b1};
        default: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE0, slot: 4'd3, last_word: 1'b1};
      endcase
    end else begin
      case (segment_index)
        4'd0: segment = '{size: SIZE_FULL, bank: MODULUS_SIDE0, slot: 4'd3, last_word: 1'b0};
        4'd1: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE1, slot: 4'd3, last_word: 1'b0};
        4'd2: segment = '{size: SIZE_FULL, bank: FACTOR_SIDE0, slot: 4'd3, last_word: 1'b0};
        default: segment = '{size: SIZE_ONE, bank: MODULUS_SIDE0, slot: 4'd3, last_word: 1'b1};
      endcase
    end
  end

  always_comb begin
    case (layout)
      LAYOUT_RSA_PRIVATE: segment_count = PRIVATE_SEGMENTS;
      LAYOUT_ECC_PRIVATE: segment_count = ECC_PRIVATE_SEGMENTS;
      LAYOUT_ECC_PUBLIC: segment_count = ECC_PUBLIC_SEGMENTS;
      default: segment_count = PUBLIC_SEGMENTS;
    endcase
  end

endmodule
