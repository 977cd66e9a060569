// Poly1305 multiply-add mod 2^130 - 5 on 13-bit limbs: a * b + m, in six stages. The result
// has limbs below 2^14 and is only partly reduced, which the next multiply accepts as is.
module arr_chacha_poly_mul (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  arr_chacha_pkg::poly_value_t in_a,
    input  arr_chacha_pkg::poly_value_t in_b,
    input  arr_chacha_pkg::poly_block_t in_m,
    input  arr_chacha_pkg::poly_tag_t   in_tag,
    output logic                        out_valid,
    output arr_chacha_pkg::poly_value_t out_value,
    output arr_chacha_pkg::poly_tag_t   out_tag
);

  import arr_chacha_pkg::*;

  localparam int unsigned STAGES = 6;
  localparam int unsigned COLUMNS = 2 * LIMBS - 1;
  localparam int unsigned PRODUCT_W = 2 * WIDE_LIMB_W;
  localparam int unsigned HALF_W = PRODUCT_W + 3;
  localparam int unsigned COLUMN_W = PRODUCT_W + 4;
  localparam int unsigned FOLDED_W = COLUMN_W + 3;
  localparam int unsigned CARRY_W = FOLDED_W - LIMB_W;
  localparam int unsigned CARRIED_W = CARRY_W + 3;

  // Pipeline registers are packed arrays, so synthesis keeps them as flops rather than memories
  logic [STAGES-1:0] stage_valid;
  poly_tag_t [STAGES-1:0] stage_tag;

  // Valid and tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[0] <= in_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_tag[0] <= in_tag;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // Operands
  poly_value_t operand_a;
  poly_value_t operand_b;
  poly_block_t [3:0] addend;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      operand_a <= in_a;
      operand_b <= in_b;
      addend[0] <= in_m;
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (stage_valid[stage-1]) begin
        addend[stage] <= addend[stage-1];
      end
    end
  end

  // Partial products, 14 x 14 bits each
  logic [LIMBS-1:0][LIMBS-1:0][PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int row = 0; row < LIMBS; row++) begin
        for (int column = 0; column < LIMBS; column++) begin
          product[row][column] <= PRODUCT_W'(operand_a[row]) * PRODUCT_W'(operand_b[column]);
        end
      end
    end
  end

  // Column sums in two halves of at most five products each
  logic [COLUMNS-1:0][HALF_W-1:0] half_low;
  logic [COLUMNS-1:0][HALF_W-1:0] half_high;
  logic [COLUMNS-1:0][HALF_W-1:0] half_low_next;
  logic [COLUMNS-1:0][HALF_W-1:0] half_high_next;

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      half_low_next[column]  = '0;
      half_high_next[column] = '0;
    end
    for (int row = 0; row < LIMBS; row++) begin
      for (int column = 0; column < LIMBS; column++) begin
        if (row < LIMBS / 2) begin
          half_low_next[row+column] = half_low_next[row+column] + HALF_W'(product[row][column]);
        end else begin
          half_high_next[row+column] = half_high_next[row+column] + HALF_W'(product[row][column]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      half_low  <= half_low_next;
      half_high <= half_high_next;
    end
  end

  logic [COLUMNS-1:0][COLUMN_W-1:0] column_sum;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int column = 0; column < COLUMNS; column++) begin
        column_sum[column] <= COLUMN_W'(half_low[column]) + COLUMN_W'(half_high[column]);
      end
    end
  end

  // Fold at 2^130 = 5 and add the block
  logic [LIMBS-1:0][FOLDED_W-1:0] folded;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      for (int limb = 0; limb < LIMBS; limb++) begin
        if (limb + LIMBS < COLUMNS) begin
          folded[limb] <= FOLDED_W'(column_sum[limb]) +
              (FOLDED_W'(column_sum[limb+LIMBS]) << 2) + FOLDED_W'(column_sum[limb+LIMBS]) +
              FOLDED_W'(addend[3][limb]);
        end else begin
          folded[limb] <= FOLDED_W'(column_sum[limb]) + FOLDED_W'(addend[3][limb]);
        end
      end
    end
  end

  // Two carry passes, the top carry wrapping round as 5
  logic [LIMBS-1:0][CARRIED_W-1:0] pass_one;
  logic [CARRY_W-1:0] wrap_one;
  logic [CARRIED_W-LIMB_W-1:0] wrap_two;

  assign wrap_one = CARRY_W'(folded[LIMBS-1] >> LIMB_W);
  assign wrap_two = (CARRIED_W - LIMB_W)'(pass_one[LIMBS-1] >> LIMB_W);

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      pass_one[0] <= CARRIED_W'(folded[0][LIMB_W-1:0]) + (CARRIED_W'(wrap_one) << 2) +
          CARRIED_W'(wrap_one);
      for (int limb = 1; limb < LIMBS; limb++) begin
        pass_one[limb] <= CARRIED_W'(folded[limb][LIMB_W-1:0]) + CARRIED_W'(folded[limb-1] >> LIMB_W);
      end
    end
  end

  always_comb begin
    out_value[0] = WIDE_LIMB_W'(pass_one[0][LIMB_W-1:0]) + (WIDE_LIMB_W'(wrap_two) << 2) +
        WIDE_LIMB_W'(wrap_two);
    for (int limb = 1; limb < LIMBS; limb++) begin
      out_value[limb] = WIDE_LIMB_W'(pass_one[limb][LIMB_W-1:0]) +
          WIDE_LIMB_W'(pass_one[limb-1] >> LIMB_W);
    end
  end

  assign out_valid = stage_valid[STAGES-1];
  assign out_tag   = stage_tag[STAGES-1];

endmodule
