// NIST P-256 and P-384 constants (FIPS 186-5, SP 800-186) and their Montgomery factors
package arr_pka_curve_pkg;

  import arr_pka_pkg::*;

  localparam int unsigned CURVE_MAX_W = 384;
  localparam int unsigned P256_WORDS = 4;
  localparam int unsigned P384_WORDS = 6;

  // P-256
  localparam logic [255:0] P256_P =
      256'hffffffff00000001000000000000000000000000ffffffffffffffffffffffff;
  localparam logic [255:0] P256_N =
      256'hffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc632551;
  localparam logic [255:0] P256_B =
      256'h5ac635d8aa3a93e7b3ebbd55769886bc651d06b0cc53b0f63bce3c3e27d2604b;
  localparam logic [255:0] P256_GX =
      256'h6b17d1f2e12c4247f8bce6e563a440f277037d812deb33a0f4a13945d898c296;
  localparam logic [255:0] P256_GY =
      256'h4fe342e2fe1a7f9b8ee7eb4a7c0f9e162bce33576b315ececbb6406837bf51f5;

  // R^2 mod p and R^2 mod n with R = 2^320, one word above the curve size for lazy products
  localparam logic [255:0] P256_R2P =
      256'hfffffff700000000fffffffd000000050000000c00000002fffffffdfffffff9;
  localparam logic [255:0] P256_R2N =
      256'h3241df4f6500fadee6707de7ee321683ec1ef1a5ef21d5d41d867c1433e0aef3;

  // -p^-1 and -n^-1 mod 2^64
  localparam logic [63:0] P256_PPRIME = 64'h0000000000000001;
  localparam logic [63:0] P256_NPRIME = 64'hccd1c8aaee00bc4f;

  // P-384
  localparam logic [383:0] P384_P = {
    192'hffffffffffffffffffffffffffffffffffffffffffffffff,
    192'hfffffffffffffffeffffffff0000000000000000ffffffff
  };
  localparam logic [383:0] P384_N = {
    192'hffffffffffffffffffffffffffffffffffffffffffffffff,
    192'hc7634d81f4372ddf581a0db248b0a77aecec196accc52973
  };
  localparam logic [383:0] P384_B = {
    192'hb3312fa7e23ee7e4988e056be3f82d19181d9c6efe814112,
    192'h0314088f5013875ac656398d8a2ed19d2a85c8edd3ec2aef
  };
  localparam logic [383:0] P384_GX = {
    192'haa87ca22be8b05378eb1c71ef320ad746e1d3b628ba79b98,
    192'h59f741e082542a385502f25dbf55296c3a545e3872760ab7
  };
  localparam logic [383:0] P384_GY = {
    192'h3617de4a96262c6f5d9e98bf9292dc29f8f41dbd289a147c,
    192'he9da3113b5f0b8c00a60b1ce1d7e819d7a431d7c90ea0e5f
  };

  // R = 2^448
  localparam logic [383:0] P384_R2P = {
    192'h0000000200000000fffffffe000000000000000200000000,
    192'hfffffffe0000000200000000ffffffffffffffff00000001
  };
  localparam logic [383:0] P384_R2N = {
    192'hd40d49174aab1cc5bf030606de609f43cc9601f9f4a0e792,
    192'h0c42c98aa72d2d8e43bcf715399000ed42a6fc1a99562811
  };

  localparam logic [63:0] P384_PPRIME = 64'h0000000100000001;
  localparam logic [63:0] P384_NPRIME = 64'h6ed46089e88fdc45;

  // Constants loaded into operand memory at the start of every ECC job, in load order. A
  // one-word item goes to the last word of its slot, where the lanes look for -N^-1.
  localparam int unsigned CURVE_ITEMS = 11;
  localparam int unsigned CURVE_ITEM_W = 4;

  typedef struct packed {
    bank_t                  bank;
    logic [SLOT_W-1:0]      slot;
    logic                   last_word;
    logic [CURVE_MAX_W-1:0] value;
  } curve_item_t;

  localparam bank_t CURVE_MODULUS = '{side: 1'b0, kind: KIND_MODULUS};
  localparam bank_t CURVE_FACTOR = '{side: 1'b0, kind: KIND_FACTOR};
  localparam bank_t CURVE_MODULUS_SIDE1 = '{side: 1'b1, kind: KIND_MODULUS};

  function automatic curve_item_t curve_item(input logic p384,
                                             input logic [CURVE_ITEM_W-1:0] index);
    curve_item_t item;
    item.last_word = 1'b0;
    case (index)
      4'd0: begin
        item.bank  = CURVE_MODULUS;
        item.slot  = 4'd0;
        item.value = p384 ? P384_P : CURVE_MAX_W'(P256_P);
      end
      4'd1: begin
        item.bank  = CURVE_MODULUS;
        item.slot  = 4'd1;
        item.value = p384 ? P384_N : CURVE_MAX_W'(P256_N);
      end
      4'd2: begin
        item.bank = CURVE_MODULUS;
        item.slot = 4'd0;
        item.last_word = 1'b1;
        item.value = CURVE_MAX_W'(p384 ? P384_PPRIME : P256_PPRIME);
      end
      4'd3: begin
        item.bank = CURVE_MODULUS;
        item.slot = 4'd1;
        item.last_word = 1'b1;
        item.value = CURVE_MAX_W'(p384 ? P384_NPRIME : P256_NPRIME);
      end
      4'd4: begin
        item.bank  = CURVE_FACTOR;
        item.slot  = 4'd0;
        item.value = p384 ? P384_R2P : CURVE_MAX_W'(P256_R2P);
      end
      4'd5: begin
        item.bank  = CURVE_FACTOR;
        item.slot  = 4'd1;
        item.value = p384 ? P384_R2N : CURVE_MAX_W'(P256_R2N);
      end
      4'd6: begin
        item.bank  = CURVE_FACTOR;
        item.slot  = 4'd2;
        item.value = p384 ? P384_B : CURVE_MAX_W'(P256_B);
      end
      4'd7: begin
        item.bank  = CURVE_FACTOR;
        item.slot  = 4'd3;
        item.value = p384 ? P384_GX : CURVE_MAX_W'(P256_GX);
      end
      4'd8: begin
        item.bank  = CURVE_FACTOR;
        item.slot  = 4'd4;
        item.value = p384 ? P384_GY : CURVE_MAX_W'(P256_GY);
      end

      // Second copy of p and -p^-1 for lane 1
      4'd9: begin
        item.bank  = CURVE_MODULUS_SIDE1;
        item.slot  = 4'd3;
        item.value = p384 ? P384_P : CURVE_MAX_W'(P256_P);
      end
      default: begin
        item.bank = CURVE_MODULUS_SIDE1;
        item.slot = 4'd3;
        item.last_word = 1'b1;
        item.value = CURVE_MAX_W'(p384 ? P384_PPRIME : P256_PPRIME);
      end
    endcase
    return item;
  endfunction

endpackage
