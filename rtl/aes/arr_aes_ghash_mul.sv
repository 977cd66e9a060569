// GF(2^128) multiplier with one Karatsuba level, summing TERMS products before the reduction.
// Stage 1 forms the three 64x64 carry-less products of every term and adds them term by term,
// stage 2 recombines them into the 255-bit product, and the reduction by x^128 + x^7 + x^2 +
// x + 1 is left combinational on the output for the caller to register.
module arr_aes_ghash_mul #(
    parameter int unsigned TERMS = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic [127:0] in_a       [TERMS],
    input  logic [127:0] in_b       [TERMS],
    output logic         out_valid,
    output logic [127:0] out_product
);

  // Bit k of the product is the parity of a[i] & b[k-i]. The reversed, zero-framed copy of b
  // turns each diagonal into one 64-bit slice, so the parity is a balanced XOR tree.
  function automatic logic [126:0] clmul64(input logic [63:0] a, input logic [63:0] b);
    logic [188:0] framed;
    logic [126:0] result;
    framed = '0;
    for (int i = 0; i < 64; i++) begin
      framed[63+i] = b[63-i];
    end
    for (int k = 0; k < 127; k++) begin
      result[k] = ^(a & framed[126-k+:64]);
    end
    return result;
  endfunction

  // Karatsuba products, summed over the terms
  typedef struct packed {
    logic [126:0] high;
    logic [126:0] low;
    logic [126:0] middle;
  } products_t;

  function automatic products_t karatsuba(input logic [127:0] a[TERMS],
                                          input logic [127:0] b[TERMS]);
    products_t sum;
    sum = '0;
    for (int t = 0; t < int'(TERMS); t++) begin
      sum.high = sum.high ^ clmul64(a[t][127:64], b[t][127:64]);
      sum.low = sum.low ^ clmul64(a[t][63:0], b[t][63:0]);
      sum.middle = sum.middle ^ clmul64(a[t][127:64] ^ a[t][63:0], b[t][127:64] ^ b[t][63:0]);
    end
    return sum;
  endfunction

  logic valid_s1;
  logic [126:0] high_s1;
  logic [126:0] low_s1;
  logic [126:0] middle_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  // We form the products inside the enabled block rather than in an always_comb, so the
  // simulator skips them in the cycles without an input
  always_ff @(posedge clk) begin
    if (in_valid) begin
      {high_s1, low_s1, middle_s1} <= karatsuba(in_a, in_b);
    end
  end

  // Recombination
  logic [254:0] product_s2_next;

  always_comb begin
    product_s2_next = {128'h0, low_s1};
    product_s2_next = product_s2_next ^ {high_s1, 128'h0};
    product_s2_next = product_s2_next ^ {64'h0, middle_s1 ^ high_s1 ^ low_s1, 64'h0};
  end

  logic [254:0] product_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product_s2 <= product_s2_next;
    end
  end

  // Reduction, folding the bits above 127 back twice
  logic [133:0] folded;
  logic [ 12:0] spill;

  always_comb begin
    folded = {7'h0, product_s2[254:128]};
    folded = folded ^ {6'h0, product_s2[254:128], 1'b0};
    folded = folded ^ {5'h0, product_s2[254:128], 2'b0};
    folded = folded ^ {product_s2[254:128], 7'b0};
    spill = {7'h0, folded[133:128]};
    spill = spill ^ {6'h0, folded[133:128], 1'b0};
    spill = spill ^ {5'h0, folded[133:128], 2'b0};
    spill = spill ^ {folded[133:128], 7'b0};
    out_product = product_s2[127:0] ^ folded[127:0] ^ {115'h0, spill};
  end

endmodule
