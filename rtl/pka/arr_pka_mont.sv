// One Montgomery lane: word-serial CIOS multiplication on two pipelined 64x64 multipliers.
// Row i adds a_i*B and m_i*N into the accumulator one column per cycle and shifts it down a
// word. The quotient digit of the next row is formed during the current row in a spare slot,
// as m = T0*n' + a*(b0*n'), so rows follow each other without waiting on the multipliers
// once the row is longer than the quotient loop. Results below 2N go to operand memory.
// In narrow mode the top words of B and N are known to be at most 1 and 0, so the top column
// is a select of a_i added in the top stage, and the multipliers skip it.
module arr_pka_mont
  import arr_pka_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  mont_cmd_t               cmd,
    output logic                    busy,
    output mem_read_t               mem_read_a,
    output mem_read_t               mem_read_b,
    output mem_read_t               mem_read_n,
    input  logic       [WORD_W-1:0] mem_data_a,
    input  logic       [WORD_W-1:0] mem_data_b,
    input  logic       [WORD_W-1:0] mem_data_n,
    output mem_write_t              mem_write
);

  // Spare slot position, late enough for T0 of the next row and early enough for its m
  localparam int unsigned SPARE_POSITION = MUL_LATENCY + 4;
  localparam int unsigned MIN_PERIOD = 2 * MUL_LATENCY + 6;
  localparam int unsigned PROLOGUE_CYCLES = 2 * MUL_LATENCY + 2;
  localparam int unsigned POSITION_W = 7;
  localparam int unsigned ACC_DEPTH = 128;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_DEPTH);
  localparam int unsigned COLUMN_W = WORD_W + 3;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PROLOGUE,
    STATE_ROWS
  } state_e;

  typedef enum logic [1:0] {
    SLOT_COLUMN,
    SLOT_SPARE,
    SLOT_BETA,
    SLOT_FIRST_M
  } slot_kind_e;

  typedef struct packed {
    logic                    valid;
    slot_kind_e              kind;
    logic [WORD_COUNT_W-1:0] col;
    logic                    first_row;
    logic                    last_row;
    logic                    last_col;
    logic                    narrow;
    word_addr_t              d;
  } slot_t;

  state_e state;

  // The lane counts columns with issue_cols, so the command's own cols field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  mont_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [POSITION_W-1:0] period;
  logic [WORD_COUNT_W-1:0] issue_cols;
  logic [POSITION_W-1:0] prologue_count;
  logic [WORD_COUNT_W-1:0] row;
  logic [POSITION_W-1:0] position;

  logic [WORD_W-1:0] nprime;
  logic [WORD_W-1:0] beta;
  logic [WORD_W-1:0] a_current;
  logic [WORD_W-1:0] a_next;
  logic [WORD_W-1:0] m_current;
  logic [WORD_W-1:0] m_next;
  logic [WORD_W-1:0] t0_next;

  // Issue sequence
  logic last_position;
  logic last_row;
  logic column_read;
  logic spare_read;
  logic [WORD_COUNT_W-1:0] column_index;

  always_comb begin
    if (position < POSITION_W'(SPARE_POSITION)) begin
      column_index = WORD_COUNT_W'(position);
    end else begin
      column_index = WORD_COUNT_W'(position - 1'b1);
    end
  end

  assign last_position = (position == period - 1'b1);
  assign last_row = (row == cmd_q.rows - 1'b1);
  assign column_read = (state == STATE_ROWS) && (position != POSITION_W'(SPARE_POSITION))
      && (column_index < issue_cols);
  assign spare_read = (state == STATE_ROWS) && (position == POSITION_W'(SPARE_POSITION))
      && !last_row;
  assign cmd_ready = (state == STATE_IDLE);

  // Top words of B and N, read at the end of the prologue of a narrow product. The read must
  // not come earlier, because the previous product writes its own top word up to nine cycles
  // after its last issue, and B is often that result.
  localparam int unsigned TOP_READ_COUNT = PROLOGUE_CYCLES - 2;

  logic top_read;
  logic top_read_s1;
  logic b_top_bit;

  assign top_read = (state == STATE_PROLOGUE) && (prologue_count == POSITION_W'(TOP_READ_COUNT))
      && cmd_q.narrow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_read_s1 <= 1'b0;
    end else begin
      top_read_s1 <= top_read;
    end
  end

  always_ff @(posedge clk) begin
    if (top_read_s1) begin
      b_top_bit <= mem_data_b[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      prologue_count <= '0;
      row <= '0;
      position <= '0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (cmd_valid) begin
            state <= STATE_PROLOGUE;
            prologue_count <= '0;
          end
        end
        STATE_PROLOGUE: begin
          prologue_count <= prologue_count + 1'b1;
          if (prologue_count == POSITION_W'(PROLOGUE_CYCLES - 1)) begin
            state <= STATE_ROWS;
            row <= '0;
            position <= '0;
          end
        end
        STATE_ROWS: begin
          position <= position + 1'b1;
          if (last_position) begin
            position <= '0;
            row <= row + 1'b1;
            if (last_row) begin
              state <= STATE_IDLE;
            end
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Row period: every issued column plus the spare slot
  logic [WORD_COUNT_W-1:0] cmd_issue_cols;

  assign cmd_issue_cols = cmd.cols - WORD_COUNT_W'(cmd.narrow);

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_q <= cmd;
      issue_cols <= cmd_issue_cols;
      if (cmd_issue_cols + 1'b1 > WORD_COUNT_W'(MIN_PERIOD)) begin
        period <= POSITION_W'(cmd_issue_cols) + 1'b1;
      end else begin
        period <= POSITION_W'(MIN_PERIOD);
      end
    end
  end

  // Operand reads
  always_comb begin
    mem_read_a = '0;
    mem_read_b = '0;
    mem_read_n = '0;
    if (state == STATE_PROLOGUE && prologue_count == '0) begin
      mem_read_b.valid = 1'b1;
      mem_read_b.addr  = cmd_q.b;
      mem_read_n.valid = 1'b1;
      mem_read_n.addr  = cmd_q.nprime;
    end
    if (top_read) begin
      mem_read_b.valid = 1'b1;
      mem_read_b.addr = cmd_q.b;
      mem_read_b.addr.offset = cmd_q.b.offset + BANK_ADDR_W'(issue_cols);
      mem_read_n.valid = 1'b1;
      mem_read_n.addr = cmd_q.n;
      mem_read_n.addr.offset = cmd_q.n.offset + BANK_ADDR_W'(issue_cols);
    end
    if (state == STATE_PROLOGUE && prologue_count == POSITION_W'(MUL_LATENCY + 1)) begin
      mem_read_a.valid = 1'b1;
      mem_read_a.addr  = cmd_q.a;
    end
    if (column_read) begin
      mem_read_b.valid = 1'b1;
      mem_read_b.addr = cmd_q.b;
      mem_read_b.addr.offset = cmd_q.b.offset + BANK_ADDR_W'(column_index);
      mem_read_n.valid = 1'b1;
      mem_read_n.addr = cmd_q.n;
      mem_read_n.addr.offset = cmd_q.n.offset + BANK_ADDR_W'(column_index);
    end
    if (spare_read) begin
      mem_read_a.valid = 1'b1;
      mem_read_a.addr = cmd_q.a;
      mem_read_a.addr.offset = cmd_q.a.offset + BANK_ADDR_W'(row) + 1'b1;
    end
  end

  // Slot control, one cycle after the reads
  slot_t slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
    end else begin
      slot_s1 <= '0;
      if (state == STATE_PROLOGUE && prologue_count == '0) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind  <= SLOT_BETA;
      end
      if (state == STATE_PROLOGUE && prologue_count == POSITION_W'(MUL_LATENCY + 1)) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind  <= SLOT_FIRST_M;
      end
      if (column_read || spare_read) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind <= spare_read ? SLOT_SPARE : SLOT_COLUMN;
        slot_s1.col <= column_index;
        slot_s1.first_row <= (row == '0);
        slot_s1.last_row <= last_row;
        slot_s1.last_col <= (column_index == issue_cols - 1'b1);
        slot_s1.narrow <= cmd_q.narrow;
        slot_s1.d <= cmd_q.d;
      end
    end
  end

  // Multiplier operands
  mul_operands_t product_ab_operands;
  mul_operands_t product_mn_operands;
  logic product_ab_issue;
  logic product_mn_issue;

  always_comb begin
    product_ab_issue = 1'b0;
    product_mn_issue = 1'b0;
    product_ab_operands = '0;
    product_mn_operands = '0;
    if (slot_s1.valid) begin
      case (slot_s1.kind)
        SLOT_BETA: begin
          product_mn_issue = 1'b1;
          product_mn_operands = '{a: mem_data_b, b: mem_data_n};
        end
        SLOT_FIRST_M: begin
          product_ab_issue = 1'b1;
          product_ab_operands = '{a: mem_data_a, b: beta};
        end
        SLOT_SPARE: begin
          product_ab_issue = 1'b1;
          product_ab_operands = '{a: mem_data_a, b: beta};
          product_mn_issue = 1'b1;
          product_mn_operands = '{a: t0_next, b: nprime};
        end
        default: begin
          product_ab_issue = 1'b1;
          product_ab_operands = '{a: a_current, b: mem_data_b};
          product_mn_issue = 1'b1;
          product_mn_operands = '{a: m_current, b: mem_data_n};
        end
      endcase
    end
  end

  // Row registers: a and m change hands at the last slot of a row
  logic row_end_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_end_s1 <= 1'b0;
    end else begin
      row_end_s1 <= (state == STATE_ROWS) && last_position;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_s1.valid && slot_s1.kind == SLOT_BETA) begin
      nprime <= mem_data_n;
    end
    if (slot_s1.valid && slot_s1.kind == SLOT_FIRST_M) begin
      a_current <= mem_data_a;
    end
    if (slot_s1.valid && slot_s1.kind == SLOT_SPARE) begin
      a_next <= mem_data_a;
    end
    if (row_end_s1) begin
      a_current <= a_next;
    end
  end

  logic product_ab_valid;
  logic product_mn_valid;
  logic [PRODUCT_W-1:0] product_ab;
  logic [PRODUCT_W-1:0] product_mn;

  arr_pka_mul64 multiplier_ab (
      .clk           (clk),
      .rst_n         (rst_n),
      .operands_valid(product_ab_issue),
      .operands      (product_ab_operands),
      .product_valid (product_ab_valid),
      .product       (product_ab)
  );

  arr_pka_mul64 multiplier_mn (
      .clk           (clk),
      .rst_n         (rst_n),
      .operands_valid(product_mn_issue),
      .operands      (product_mn_operands),
      .product_valid (product_mn_valid),
      .product       (product_mn)
  );

  // Slot control follows the products
  slot_t slot_pipe[MUL_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < MUL_LATENCY; k++) begin
        slot_pipe[k] <= '0;
      end
    end else begin
      slot_pipe[0] <= slot_s1;
      for (int k = 1; k < MUL_LATENCY; k++) begin
        slot_pipe[k] <= slot_pipe[k-1];
      end
    end
  end

  slot_t slot_x;
  assign slot_x = slot_pipe[MUL_LATENCY-1];

  // Accumulator, read one cycle ahead of the column stage
  logic acc_read_enable;
  logic acc_write_enable;
  logic [ACC_ADDR_W-1:0] acc_write_addr;
  logic [WORD_W-1:0] acc_write_data;
  logic [WORD_W-1:0] acc_read_data;

  assign acc_read_enable = slot_pipe[MUL_LATENCY-2].valid
      && slot_pipe[MUL_LATENCY-2].kind == SLOT_COLUMN && !slot_pipe[MUL_LATENCY-2].first_row;

  arr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ACC_DEPTH)
  ) accumulator (
      .clk         (clk),
      .write_enable(acc_write_enable),
      .write_addr  (acc_write_addr),
      .write_data  (acc_write_data),
      .read_enable (acc_read_enable),
      .read_addr   (ACC_ADDR_W'(slot_pipe[MUL_LATENCY-2].col)),
      .read_data   (acc_read_data)
  );

  // Prologue and spare products
  always_ff @(posedge clk) begin
    if (slot_x.valid && slot_x.kind == SLOT_BETA) begin
      beta <= product_mn[WORD_W-1:0];
    end
    if (slot_x.valid && slot_x.kind == SLOT_FIRST_M) begin
      m_current <= product_ab[WORD_W-1:0];
    end
    if (slot_x.valid && slot_x.kind == SLOT_SPARE) begin
      m_next <= product_ab[WORD_W-1:0] + product_mn[WORD_W-1:0];
    end
    if (row_end_s1) begin
      m_current <= m_next;
    end
  end

  // Column stage: five words into two rows
  function automatic logic [2*COLUMN_W-1:0] column_adders(
      input logic [COLUMN_W-1:0] x, input logic [COLUMN_W-1:0] y, input logic [COLUMN_W-1:0] z);
    logic [COLUMN_W-1:0] sum;
    logic [COLUMN_W-1:0] carry;
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    return {carry, sum};
  endfunction

  logic [WORD_W-1:0] high_ab;
  logic [WORD_W-1:0] high_mn;
  logic [COLUMN_W-1:0] column_terms[5];
  logic [COLUMN_W-1:0] column_level1[4];
  logic [COLUMN_W-1:0] column_level2[3];
  logic [COLUMN_W-1:0] column_level3[2];
  logic x_column;

  assign x_column = slot_x.valid && slot_x.kind == SLOT_COLUMN && product_ab_valid
      && product_mn_valid;

  always_comb begin
    column_terms[0] = slot_x.first_row ? '0 : COLUMN_W'(acc_read_data);
    column_terms[1] = COLUMN_W'(product_ab[WORD_W-1:0]);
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
  end

  slot_t slot_y;
  logic [COLUMN_W-1:0] sum_y;
  logic [COLUMN_W-1:0] carry_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_y <= '0;
    end else begin
      slot_y <= x_column ? slot_x : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (x_column) begin
      sum_y   <= column_level3[0];
      carry_y <= column_level3[1];
      high_ab <= product_ab[PRODUCT_W-1:WORD_W];
      high_mn <= product_mn[PRODUCT_W-1:WORD_W];
    end
  end

  // Carry stage: the three-bit column carry goes to the next column a cycle later
  logic [COLUMN_W-1:0] column_total;
  logic [2:0] column_carry;

  assign column_total = sum_y + carry_y + ((slot_y.col == '0) ? '0 : COLUMN_W'(column_carry));

  // The first-row flag has been used by the top base before a slot reaches this stage
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t slot_z;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] word_z;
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
      column_carry <= column_total[COLUMN_W-1:WORD_W];
      top_pair_z <= (WORD_W + 1)'(high_ab) + (WORD_W + 1)'(high_mn);
    end
    if (slot_z.valid && slot_z.col == WORD_COUNT_W'(1)) begin
      t0_next <= word_z;
    end
  end

  // Top stage: the word above the last column, or in narrow mode the top column and the word
  // above it. The top of the previous row and the a_i select are added when the last column
  // is issued, which keeps the top stage at two words and a carry.
  localparam int unsigned TOP_W = WORD_W + 2;

  logic [TOP_W-1:0] top_total;
  logic [TOP_W-1:0] top_base;
  logic [1:0] top_word;
  logic top_valid;
  logic [WORD_COUNT_W-1:0] top_col;
  logic top_last_row;
  logic top_narrow;
  word_addr_t top_d;
  logic [WORD_W-1:0] word_top;
  logic [WORD_W-1:0] top_select;

  assign top_select = (slot_s1.narrow && b_top_bit) ? a_current : '0;

  always_ff @(posedge clk) begin
    if (slot_s1.valid && slot_s1.kind == SLOT_COLUMN && slot_s1.last_col) begin
      top_base <= TOP_W'(top_select) + (slot_s1.first_row ? '0 : TOP_W'(top_word));
    end
  end

  assign top_total = TOP_W'(top_pair_z) + TOP_W'(column_carry) + top_base;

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
      top_word <= top_total[TOP_W-1:WORD_W];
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

  // Result words: column c gives word c-1, the top stage gives the last word
  logic column_result;
  logic result_valid;
  logic [WORD_COUNT_W-1:0] result_index;
  logic [WORD_W-1:0] result_word;
  logic result_last_row;
  word_addr_t result_d;

  assign column_result = slot_z.valid && slot_z.kind == SLOT_COLUMN && slot_z.col != '0;

  always_comb begin
    result_valid = 1'b0;
    result_index = '0;
    result_word = word_z;
    result_last_row = slot_z.last_row;
    result_d = slot_z.d;
    if (upper_valid) begin
      result_valid = 1'b1;
      result_index = top_col + 1'b1;
      result_word = WORD_W'(top_word);
      result_last_row = 1'b1;
      result_d = top_d;
    end else if (top_valid) begin
      result_valid = 1'b1;
      result_index = top_col;
      result_word = word_top;
      result_last_row = top_last_row;
      result_d = top_d;
    end else if (column_result) begin
      result_valid = 1'b1;
      result_index = slot_z.col - 1'b1;
    end
  end

  assign acc_write_enable = result_valid && !result_last_row;
  assign acc_write_addr   = ACC_ADDR_W'(result_index);
  assign acc_write_data   = result_word;

  always_comb begin
    mem_write = '0;
    mem_write.valid = result_valid && result_last_row;
    mem_write.addr = result_d;
    mem_write.addr.offset = result_d.offset + BANK_ADDR_W'(result_index);
    mem_write.data = result_word;
  end

  assign busy = (state != STATE_IDLE) || slot_s1.valid || slot_y.valid || slot_z.valid
      || top_valid || upper_valid || top_read_s1 || (|{slot_pipe[0].valid, slot_pipe[1].valid,
      slot_pipe[2].valid, slot_pipe[3].valid});

endmodule
