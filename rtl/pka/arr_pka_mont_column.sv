// Column, carry and top stages of a Montgomery lane, with the lane's accumulator.
// The column stage sums the low product words of a slot with the accumulator word and the
// high words of the previous column in carry-save form, and the carry stage resolves them
// with the carry of the previous column. A pair slot holds two adjacent columns, each with
// one m*n product, and resolves both in one carry stage by carry select on the middle carry.
// Column c gives word c-1 of the next row, the top stage gives the last word and the small
// word above it, and the last row goes to operand memory.
module arr_pka_mont_column
  import arr_pka_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the accumulator read fields of the slot one cycle ahead are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mont_slot_t                         slot_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mont_slot_t                         slot_x,
    input  logic                               product_ab_valid,
    input  logic                               product_mn_valid,
    input  logic       [        PRODUCT_W-1:0] product_ab,
    input  logic       [        PRODUCT_W-1:0] product_mn,
    input  logic       [       MONT_TOP_W-1:0] top_base,
    output logic       [           WORD_W-1:0] t0_next,
    output logic       [MONT_TOP_W-WORD_W-1:0] top_word,
    output logic                               top_msb,
    output logic                               busy,
    output mem_write_t                         mem_write
);

  localparam int unsigned ACC_DEPTH = 64;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_DEPTH);
  localparam int unsigned COLUMN_W = WORD_W + 3;
  localparam int unsigned MIDDLE_CARRIES = 3;

  // Accumulator in even and odd words, read one cycle ahead of the column stage. A pair
  // (always an even column and the odd one above it) reads both banks and writes both. The
  // last issued column reads word_top, which the top stage keeps, rather than the banks.
  logic acc_read;
  logic even_read_enable;
  logic odd_read_enable;
  logic even_write_enable;
  logic odd_write_enable;
  logic [ACC_ADDR_W-1:0] even_write_addr;
  logic [ACC_ADDR_W-1:0] odd_write_addr;
  logic [WORD_W-1:0] even_write_data;
  logic [WORD_W-1:0] odd_write_data;
  logic [WORD_W-1:0] even_read_data;
  logic [WORD_W-1:0] odd_read_data;

  assign acc_read = slot_read.valid && slot_read.kind == SLOT_COLUMN && !slot_read.first_row;
  assign even_read_enable = acc_read && (slot_read.pair || !slot_read.col[0]);
  assign odd_read_enable = acc_read && (slot_read.pair || slot_read.col[0]);

  arr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ACC_DEPTH),
      .MACRO(1'b1)
  ) accumulator_even (
      .clk         (clk),
      .write_enable(even_write_enable),
      .write_addr  (even_write_addr),
      .write_data  (even_write_data),
      .read_enable (even_read_enable),
      .read_addr   (slot_read.col[ACC_ADDR_W:1]),
      .read_data   (even_read_data)
  );

  arr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ACC_DEPTH),
      .MACRO(1'b1)
  ) accumulator_odd (
      .clk         (clk),
      .write_enable(odd_write_enable),
      .write_addr  (odd_write_addr),
      .write_data  (odd_write_data),
      .read_enable (odd_read_enable),
      .read_addr   (slot_read.col[ACC_ADDR_W:1]),
      .read_data   (odd_read_data)
  );

  // Column stage: five words into two rows for the low column, three for a pair's upper one
  function automatic logic [2*COLUMN_W-1:0] column_adders(
      input logic [COLUMN_W-1:0] x, input logic [COLUMN_W-1:0] y, input logic [COLUMN_W-1:0] z);
    logic [COLUMN_W-1:0] sum;
    logic [COLUMN_W-1:0] carry;
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    return {carry, sum};
  endfunction

  logic [WORD_W-1:0] word_top;
  logic [WORD_W-1:0] high_ab;
  logic [WORD_W-1:0] high_mn;
  logic [WORD_W-1:0] acc_low;
  logic [COLUMN_W-1:0] column_terms[5];
  logic [COLUMN_W-1:0] column_level1[4];
  logic [COLUMN_W-1:0] column_level2[3];
  logic [COLUMN_W-1:0] column_level3[2];
  logic [COLUMN_W-1:0] upper_terms[3];
  logic [COLUMN_W-1:0] upper_level1[2];
  logic x_column;

  assign x_column = slot_x.valid && slot_x.kind == SLOT_COLUMN && product_ab_valid
      && product_mn_valid;

  always_comb begin
    if (slot_x.first_row) begin
      acc_low = '0;
    end else if (slot_x.last_col) begin
      acc_low = word_top;
    end else if (slot_x.col[0]) begin
      acc_low = odd_read_data;
    end else begin
      acc_low = even_read_data;
    end
    column_terms[0] = COLUMN_W'(acc_low);
    column_terms[1] = slot_x.pair ? '0 : COLUMN_W'(product_ab[WORD_W-1:0]);
    column_terms[2] = COLUMN_W'(product_mn[WORD_W-1:0]);
    column_terms[3] = (slot_x.col == '0) ? '0 : COLUMN_W'(high_ab);
    column_terms[4] = (slot_x.col == '0) ? '0 : COLUMN_W'(high_mn);
    {column_level1[1], column_level1[0]} =
        column_adders(column_terms[0], column_terms[1], column_terms[2]);
    column_level1[2] = column_terms[3];
    column_level1[3] = column_terms[4];
    {column_level2[1], column_level2[0]} =
        column_adders(column_level1[0], column_level1[1], column_level1[2]);
    column_level2[2] = column_level1[3];
    {column_level3[1], column_level3[0]} =
        column_adders(column_level2[0], column_level2[1], column_level2[2]);

    upper_terms[0] = slot_x.pair ? COLUMN_W'(odd_read_data) : '0;
    upper_terms[1] = slot_x.pair ? COLUMN_W'(product_ab[WORD_W-1:0]) : '0;
    upper_terms[2] = slot_x.pair ? COLUMN_W'(product_mn[PRODUCT_W-1:WORD_W]) : '0;
    {upper_level1[1], upper_level1[0]} =
        column_adders(upper_terms[0], upper_terms[1], upper_terms[2]);
  end

  mont_slot_t slot_y;
  logic [COLUMN_W-1:0] sum_y;
  logic [COLUMN_W-1:0] carry_y;
  logic [COLUMN_W-1:0] upper_sum_y;
  logic [COLUMN_W-1:0] upper_carry_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_y <= '0;
    end else begin
      slot_y <= x_column ? slot_x : '0;
    end
  end

  // A pair hands only its upper product's high word to the next column
  always_ff @(posedge clk) begin
    if (x_column) begin
      sum_y <= column_level3[0];
      carry_y <= column_level3[1];
      upper_sum_y <= upper_level1[0];
      upper_carry_y <= upper_level1[1];
      high_ab <= product_ab[PRODUCT_W-1:WORD_W];
      high_mn <= slot_x.pair ? '0 : product_mn[PRODUCT_W-1:WORD_W];
    end
  end

  // Carry stage: the three-bit column carry goes to the next column a cycle later. A pair's
  // upper column is summed for each middle carry it can get (at most 2, because the lower
  // column has at most three words) and picked by the lower column's carry.
  logic [COLUMN_W-1:0] column_total;
  logic [COLUMN_W-1:0] upper_candidates[MIDDLE_CARRIES];
  logic [COLUMN_W-1:0] upper_total;
  logic [2:0] column_carry;
  logic [2:0] middle_carry;

  assign column_total = sum_y + carry_y + ((slot_y.col == '0) ? '0 : COLUMN_W'(column_carry));
  assign middle_carry = column_total[COLUMN_W-1:WORD_W];

  always_comb begin
    for (int k = 0; k < MIDDLE_CARRIES; k++) begin
      upper_candidates[k] = upper_sum_y + upper_carry_y + COLUMN_W'(k);
    end
    case (middle_carry)
      3'd1: upper_total = upper_candidates[1];
      3'd2: upper_total = upper_candidates[2];
      default: upper_total = upper_candidates[0];
    endcase
  end

  // The first-row flag has been used by the top base before a slot reaches this stage
  /* verilator lint_off UNUSEDSIGNAL */
  mont_slot_t slot_z;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] word_z;
  logic [WORD_W-1:0] upper_word_z;
  logic [WORD_W:0] top_pair_z;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_z <= '0;
    end else begin
      slot_z <= slot_y;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_y.valid) begin
      word_z <= column_total[WORD_W-1:0];
      upper_word_z <= upper_total[WORD_W-1:0];
      column_carry <= slot_y.pair ? upper_total[COLUMN_W-1:WORD_W]
          : column_total[COLUMN_W-1:WORD_W];
      top_pair_z <= (WORD_W + 1)'(high_ab) + (WORD_W + 1)'(high_mn);
    end
    if (slot_z.valid && !slot_z.pair && slot_z.col == WORD_COUNT_W'(1)) begin
      t0_next <= word_z;
    end
    if (slot_z.valid && slot_z.pair && slot_z.col == '0) begin
      t0_next <= upper_word_z;
    end
  end

  // Top stage: the word above the last column, or in narrow mode the top column and the word
  // above it
  logic [MONT_TOP_W-1:0] top_total;
  logic top_valid;
  logic [WORD_COUNT_W-1:0] top_col;
  logic top_last_row;
  logic top_narrow;
  word_addr_t top_d;

  assign top_total = MONT_TOP_W'(top_pair_z) + MONT_TOP_W'(column_carry) + top_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_valid <= 1'b0;
    end else begin
      top_valid <= slot_z.valid && slot_z.last_col;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_z.valid && slot_z.last_col) begin
      word_top <= top_total[WORD_W-1:0];
      top_word <= top_total[MONT_TOP_W-1:WORD_W];
      top_col <= slot_z.col;
      top_last_row <= slot_z.last_row;
      top_narrow <= slot_z.narrow;
      top_d <= slot_z.d;
    end
  end

  // Word above the top column of a narrow product, written to memory after the last row
  logic upper_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_valid <= 1'b0;
    end else begin
      upper_valid <= top_valid && top_last_row && top_narrow;
    end
  end

  // Accumulator writes. A single column writes word col-1 to the bank of its parity, a pair
  // writes word col-1 to the odd bank and word col to the even one.
  logic column_result;
  logic pair_result;

  assign column_result = slot_z.valid && slot_z.kind == SLOT_COLUMN && !slot_z.pair
      && slot_z.col != '0;
  assign pair_result = slot_z.valid && slot_z.pair;

  logic [WORD_COUNT_W-1:0] result_col;

  assign result_col = slot_z.col - 1'b1;

  always_comb begin
    even_write_enable = (column_result && !result_col[0] && !slot_z.last_row) || pair_result;
    even_write_addr = slot_z.pair ? slot_z.col[ACC_ADDR_W:1] : result_col[ACC_ADDR_W:1];
    even_write_data = slot_z.pair ? upper_word_z : word_z;
    odd_write_enable = (column_result && result_col[0] && !slot_z.last_row)
        || (pair_result && slot_z.col != '0);
    odd_write_addr = result_col[ACC_ADDR_W:1];
    odd_write_data = word_z;
  end

  // Memory writes of the last row: column c gives word c-1, the top stage the last word
  always_comb begin
    mem_write = '0;
    if (upper_valid) begin
      mem_write.valid = 1'b1;
      mem_write.addr = top_d;
      mem_write.addr.offset = top_d.offset + BANK_ADDR_W'(top_col) + 1'b1;
      mem_write.data = WORD_W'(top_word);
    end else if (top_valid) begin
      mem_write.valid = top_last_row;
      mem_write.addr = top_d;
      mem_write.addr.offset = top_d.offset + BANK_ADDR_W'(top_col);
      mem_write.data = word_top;
    end else if (column_result) begin
      mem_write.valid = slot_z.last_row;
      mem_write.addr = slot_z.d;
      mem_write.addr.offset = slot_z.d.offset + BANK_ADDR_W'(result_col);
      mem_write.data = word_z;
    end
  end

  assign top_msb = word_top[WORD_W-1];

  assign busy = slot_y.valid || slot_z.valid || top_valid || upper_valid;

endmodule
