// Pipelined 64x64 multiplier for the Montgomery lanes.
// The operands are registered, split into sixteen 16x16 partial products, compressed to
// two rows by a carry-save tree and summed by a carry-select adder, one stage each, so a
// product leaves MUL_LATENCY cycles after its operands and a new pair enters every cycle.
module arr_pka_mul64
  import arr_pka_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          operands_valid,
    input  mul_operands_t                 operands,
    output logic                          product_valid,
    output logic          [PRODUCT_W-1:0] product
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned DIGITS = WORD_W / DIGIT_W;
  localparam int unsigned PARTIAL_W = 2 * DIGIT_W;
  localparam int unsigned ROWS = 7;
  localparam int unsigned BLOCK_W = 32;
  localparam int unsigned BLOCKS = PRODUCT_W / BLOCK_W;

  logic [MUL_LATENCY-1:0] valid_pipe;
  mul_operands_t operands_s0;
  logic [PARTIAL_W-1:0] partial_s1[DIGITS][DIGITS];
  logic [PRODUCT_W-1:0] sum_s2;
  logic [PRODUCT_W-1:0] carry_s2;

  // Valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[MUL_LATENCY-2:0], operands_valid};
    end
  end

  assign product_valid = valid_pipe[MUL_LATENCY-1];

  // Operand registers
  always_ff @(posedge clk) begin
    if (operands_valid) begin
      operands_s0 <= operands;
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int i = 0; i < DIGITS; i++) begin
        for (int j = 0; j < DIGITS; j++) begin
          partial_s1[i][j] <= PARTIAL_W'(operands_s0.a[i*DIGIT_W+:DIGIT_W])
              * PARTIAL_W'(operands_s0.b[j*DIGIT_W+:DIGIT_W]);
        end
      end
    end
  end

  // Pack the partial products into seven rows. Products on one diagonal sit at the same
  // weight, and diagonals of one parity are 32 bits apart, so each row holds at most one
  // product of every even or every odd diagonal without overlap.
  logic [PRODUCT_W-1:0] row[ROWS];

  always_comb begin
    int unsigned even_fill[DIGITS*2];
    int unsigned odd_fill[DIGITS*2];
    int unsigned diagonal;
    logic [2:0] index;
    for (int r = 0; r < ROWS; r++) begin
      row[r] = '0;
    end
    for (int d = 0; d < 2 * DIGITS; d++) begin
      even_fill[d] = 0;
      odd_fill[d]  = 0;
    end
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        diagonal = i + j;
        if (diagonal % 2 == 0) begin
          index = 3'(even_fill[diagonal]);
          even_fill[diagonal] = even_fill[diagonal] + 1;
        end else begin
          index = 3'(3 + odd_fill[diagonal]);
          odd_fill[diagonal] = odd_fill[diagonal] + 1;
        end
        row[index][diagonal*DIGIT_W+:PARTIAL_W] = partial_s1[i][j];
      end
    end
  end

  // Carry-save tree, 7 rows to 2 in four levels of full adders
  function automatic logic [2*PRODUCT_W-1:0] full_adder_row(
      input logic [PRODUCT_W-1:0] x, input logic [PRODUCT_W-1:0] y, input logic [PRODUCT_W-1:0] z);
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    return {carry, sum};
  endfunction

  logic [PRODUCT_W-1:0] level1[5];
  logic [PRODUCT_W-1:0] level2[4];
  logic [PRODUCT_W-1:0] level3[3];
  logic [PRODUCT_W-1:0] level4[2];

  always_comb begin
    {level1[1], level1[0]} = full_adder_row(row[0], row[1], row[2]);
    {level1[3], level1[2]} = full_adder_row(row[3], row[4], row[5]);
    level1[4] = row[6];
    {level2[1], level2[0]} = full_adder_row(level1[0], level1[1], level1[2]);
    level2[2] = level1[3];
    level2[3] = level1[4];
    {level3[1], level3[0]} = full_adder_row(level2[0], level2[1], level2[2]);
    level3[2] = level2[3];
    {level4[1], level4[0]} = full_adder_row(level3[0], level3[1], level3[2]);
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      sum_s2   <= level4[0];
      carry_s2 <= level4[1];
    end
  end

  // Carry-select adder, 32-bit blocks
  logic [BLOCK_W:0] block_sum0[BLOCKS];
  logic [BLOCK_W:0] block_sum1[BLOCKS];
  logic [PRODUCT_W-1:0] total;

  always_comb begin
    for (int k = 0; k < BLOCKS; k++) begin
      block_sum0[k] = {1'b0, sum_s2[k*BLOCK_W+:BLOCK_W]} + {1'b0, carry_s2[k*BLOCK_W+:BLOCK_W]};
      block_sum1[k] = {1'b0, sum_s2[k*BLOCK_W+:BLOCK_W]} + {1'b0, carry_s2[k*BLOCK_W+:BLOCK_W]}
          + (BLOCK_W + 1)'(1);
    end
  end

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int k = 0; k < BLOCKS; k++) begin
      if (carry) begin
        total[k*BLOCK_W+:BLOCK_W] = block_sum1[k][BLOCK_W-1:0];
        carry = block_sum1[k][BLOCK_W];
      end else begin
        total[k*BLOCK_W+:BLOCK_W] = block_sum0[k][BLOCK_W-1:0];
        carry = block_sum0[k][BLOCK_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      product <= total;
    end
  end

endmodule
