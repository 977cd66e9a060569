// Poly1305 tag: reduces the sum of the folded accumulators mod 2^130 - 5 and adds s.
// Every candidate of the last reduction and of the add is summed in parallel and one is
// picked at the end, so the tag leaves a fixed seven cycles after the fold sum.
module arr_chacha_poly_final (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  arr_chacha_pkg::poly_sum_t         in_sum,
    input  logic                      [127:0] in_s,
    output logic                              out_valid,
    output logic                      [127:0] out_tag
);

  import arr_chacha_pkg::*;

  localparam int unsigned X_W = 132;
  localparam int unsigned V_W = 128;
  localparam int unsigned CANDIDATES = 3;

  function automatic logic [X_W-1:0] csa_sum(input logic [X_W-1:0] x, input logic [X_W-1:0] y,
                                             input logic [X_W-1:0] z);
    return x ^ y ^ z;
  endfunction

  function automatic logic [X_W-1:0] csa_carry(input logic [X_W-1:0] x, input logic [X_W-1:0] y,
                                               input logic [X_W-1:0] z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Two carry passes
  logic [1:0] pass_valid;
  logic [LIMBS-1:0][WIDE_LIMB_W-1:0] pass_one;
  logic [LIMBS-1:0][WIDE_LIMB_W-1:0] pass_two;
  logic [127:0] s_pass[2];
  logic [SUM_LIMB_W-LIMB_W-1:0] wrap_one;
  logic wrap_two;

  assign wrap_one = in_sum[LIMBS-1][SUM_LIMB_W-1:LIMB_W];
  assign wrap_two = pass_one[LIMBS-1][LIMB_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= '0;
    end else begin
      pass_valid <= {pass_valid[0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pass_one[0] <= WIDE_LIMB_W'(in_sum[0][LIMB_W-1:0]) + (WIDE_LIMB_W'(wrap_one) << 2) +
          WIDE_LIMB_W'(wrap_one);
      for (int limb = 1; limb < LIMBS; limb++) begin
        pass_one[limb] <= WIDE_LIMB_W'(in_sum[limb][LIMB_W-1:0]) +
            WIDE_LIMB_W'(in_sum[limb-1][SUM_LIMB_W-1:LIMB_W]);
      end
      s_pass[0] <= in_s;
    end
    if (pass_valid[0]) begin
      pass_two[0] <= WIDE_LIMB_W'(pass_one[0][LIMB_W-1:0]) + (WIDE_LIMB_W'(wrap_two) << 2) +
          WIDE_LIMB_W'(wrap_two);
      for (int limb = 1; limb < LIMBS; limb++) begin
        pass_two[limb] <= WIDE_LIMB_W'(pass_one[limb][LIMB_W-1:0]) +
            WIDE_LIMB_W'(pass_one[limb-1][LIMB_W]);
      end
      s_pass[1] <= s_pass[0];
    end
  end

  // Candidate operands: h, h + 5 and h + 10, each with and without s
  logic [X_W-1:0] low_bits;
  logic [X_W-1:0] high_bits;
  logic [X_W-1:0] with_s_sum;
  logic [X_W-1:0] with_s_carry;
  logic [X_W-1:0] x_a[CANDIDATES];
  logic [X_W-1:0] x_b[CANDIDATES];
  logic [V_W-1:0] v_a[CANDIDATES];
  logic [V_W-1:0] v_b[CANDIDATES];

  always_comb begin
    low_bits  = '0;
    high_bits = '0;
    for (int limb = 0; limb < LIMBS; limb++) begin
      low_bits[LIMB_W*limb+:LIMB_W] = pass_two[limb][LIMB_W-1:0];
      high_bits[LIMB_W*(limb+1)] = pass_two[limb][LIMB_W];
    end
    with_s_sum   = csa_sum(low_bits, high_bits, X_W'(s_pass[1]));
    with_s_carry = csa_carry(low_bits, high_bits, X_W'(s_pass[1]));
    for (int index = 0; index < CANDIDATES; index++) begin
      x_a[index] = csa_sum(low_bits, high_bits, X_W'(5 * index));
      x_b[index] = csa_carry(low_bits, high_bits, X_W'(5 * index));
      v_a[index] = V_W'(csa_sum(with_s_sum, with_s_carry, X_W'(5 * index)));
      v_b[index] = V_W'(csa_carry(with_s_sum, with_s_carry, X_W'(5 * index)));
    end
  end

  logic add_valid;
  logic [X_W-1:0] x_sum[CANDIDATES];
  logic [V_W-1:0] v_sum[CANDIDATES];
  logic x_valid[CANDIDATES];
  // The candidate adders run in step, so the first valid stands for all of them
  /* verilator lint_off UNUSEDSIGNAL */
  logic v_valid[CANDIDATES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar index = 0; index < CANDIDATES; index++) begin : gen_candidate
    arr_chacha_wide_add #(
        .WIDTH(X_W),
        .CHUNK(33)
    ) x_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pass_valid[1]),
        .in_a     (x_a[index]),
        .in_b     (x_b[index]),
        .out_valid(x_valid[index]),
        .out_sum  (x_sum[index])
    );

    arr_chacha_wide_add #(
        .WIDTH(V_W),
        .CHUNK(32)
    ) v_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pass_valid[1]),
        .in_a     (v_a[index]),
        .in_b     (v_b[index]),
        .out_valid(v_valid[index]),
        .out_sum  (v_sum[index])
    );
  end

  assign add_valid = x_valid[0];

  // Pick the reduced value: h >= 2^130 folds once more, then h >= p subtracts p
  logic above_2_130;
  logic above_p;
  logic [1:0] pick;

  always_comb begin
    above_2_130 = x_sum[0][130];
    above_p = above_2_130 ? x_sum[2][131] : x_sum[1][130];
    pick = 2'(above_2_130) + 2'(above_p);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= add_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      out_tag <= v_sum[pick];
    end
  end

endmodule
