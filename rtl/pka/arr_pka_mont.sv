// One Montgomery lane: word-serial CIOS multiplication on two pipelined 64x64 multipliers.
// Row i adds a_i*B and m_i*N into the accumulator one column per slot and shifts it down a
// word. The quotient digit of the next row is formed during the current row in a spare slot,
// as m = T0*n' + a*(b0*n'), so rows follow each other without waiting on the multipliers
// once the row is longer than the quotient loop. This module issues the slots and feeds the
// multipliers, and arr_pka_mont_column sums the columns.
// A squaring row i adds a_i*a_i and 2*a_i*a_j for j > i only, with the doubled word formed by
// shifting B by one bit as it is read. Its columns below i hold only m_i*n_j, and those are
// issued two a slot, with the odd words of N from a copy taken during row 0.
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

  // Spare slot position, late enough for T0 of the next row and early enough for its m. A
  // squaring row from row 2 on has column 1 in its first slot, so its spare comes a cycle
  // earlier and the row may be a cycle shorter.
  localparam int unsigned SPARE_POSITION = MUL_LATENCY + 4;
  localparam int unsigned SPARE_TO_ROW = MUL_LATENCY + 2;
  localparam int unsigned PROLOGUE_CYCLES = 2 * MUL_LATENCY + 2;
  localparam int unsigned CHAINED_PROLOGUE_CYCLES = MUL_LATENCY + 1;
  localparam int unsigned CHAINED_MIN_COLS = 4;
  localparam int unsigned TOP_TAKE_POSITION = 2;
  localparam int unsigned POSITION_W = 7;
  localparam int unsigned COPY_DEPTH = 64;
  localparam int unsigned COPY_ADDR_W = $clog2(COPY_DEPTH);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PROLOGUE,
    STATE_ROWS
  } state_e;

  state_e state;

  // The lane counts columns with issue_cols, so the command's own cols field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  mont_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [WORD_COUNT_W-1:0] issue_cols;
  logic [POSITION_W-1:0] prologue_count;
  logic prologue_chained;
  logic [WORD_COUNT_W-1:0] row;
  logic [POSITION_W-1:0] position;
  logic [WORD_COUNT_W-1:0] column;

  logic [WORD_W-1:0] nprime;
  logic [WORD_W-1:0] beta;
  logic [WORD_W-1:0] beta_chained;
  logic beta_chained_valid;
  logic [WORD_W-1:0] a_current;
  logic [WORD_W-1:0] a_next;
  logic [WORD_W+1:0] a_triple;
  logic [WORD_W+1:0] a_triple_next;
  logic [WORD_W-1:0] m_current;
  logic [WORD_W-1:0] m_next;
  logic [WORD_W-1:0] t0_next;

  // Row shape
  logic last_row;
  logic [WORD_COUNT_W-1:0] low_cols;
  logic paired_row;
  logic [POSITION_W-1:0] spare_position;

  assign last_row = (row == cmd_q.rows - 1'b1);
  assign low_cols = cmd_q.square ? row : '0;
  assign paired_row = cmd_q.square && !last_row;
  assign spare_position = (paired_row && row >= WORD_COUNT_W'(2)) ?
      POSITION_W'(SPARE_POSITION - 1) : POSITION_W'(SPARE_POSITION);

  // Issue sequence. A row ends once every column has been issued and the quotient loop has
  // had its cycles. The spare slot of the last row forms T0 n' = d0 n', which is b0 n' of a
  // chained next product.
  logic spare_slot;
  logic column_read;
  logic pair_read;
  logic spare_read;
  logic [WORD_COUNT_W-1:0] column_next;
  logic columns_done;
  logic last_position;

  assign spare_slot = (position == spare_position);
  assign column_read = (state == STATE_ROWS) && !spare_slot && (column < issue_cols);
  assign pair_read = column_read && paired_row && (column + 1'b1 < low_cols);
  assign spare_read = (state == STATE_ROWS) && spare_slot;
  assign column_next = column + (pair_read ? WORD_COUNT_W'(2) : WORD_COUNT_W'(1));
  assign columns_done = column_read ? (column_next >= issue_cols) : (column >= issue_cols);
  assign last_position = (position >= spare_position + POSITION_W'(SPARE_TO_ROW - 1))
      && columns_done;
  assign cmd_ready = (state == STATE_IDLE);

  // Top words of B and N, read at the end of the prologue of a narrow product, and bit 63 of
  // the word below the top of B for a squaring. The reads must not come earlier, because the
  // previous product writes its own top words up to nine cycles after its last issue, and B
  // is often that result. A chained product takes both from the top stage instead, early in
  // row 0, when the previous product's top stage is done and its own has not begun.
  localparam int unsigned TOP_READ_COUNT = PROLOGUE_CYCLES - 2;
  localparam int unsigned BELOW_READ_COUNT = PROLOGUE_CYCLES - 1;

  logic top_read;
  logic top_read_s1;
  logic below_read;
  logic below_read_s1;
  logic b_top_bit;
  logic b_below_msb;

  assign top_read = (state == STATE_PROLOGUE) && (prologue_count == POSITION_W'(TOP_READ_COUNT))
      && cmd_q.narrow && !prologue_chained;
  assign below_read = (state == STATE_PROLOGUE)
      && (prologue_count == POSITION_W'(BELOW_READ_COUNT)) && cmd_q.square && !prologue_chained;

  logic top_take;
  logic [2:0] top_word;
  logic top_msb;

  assign top_take = (state == STATE_ROWS) && prologue_chained && (row == '0)
      && (position == POSITION_W'(TOP_TAKE_POSITION));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_read_s1   <= 1'b0;
      below_read_s1 <= 1'b0;
    end else begin
      top_read_s1   <= top_read;
      below_read_s1 <= below_read;
    end
  end

  always_ff @(posedge clk) begin
    if (top_read_s1) begin
      b_top_bit <= mem_data_b[0];
    end
    if (below_read_s1) begin
      b_below_msb <= mem_data_b[WORD_W-1];
    end
    if (top_take) begin
      b_top_bit   <= top_word[0];
      b_below_msb <= top_msb;
    end
  end

  // A chained product skips b0 n', so its prologue only forms m0
  logic accept_chained;
  logic prologue_first_m;
  logic prologue_last;

  assign accept_chained = cmd.chained && beta_chained_valid
      && (cmd.cols - WORD_COUNT_W'(cmd.narrow) >= WORD_COUNT_W'(CHAINED_MIN_COLS));
  assign prologue_first_m = (state == STATE_PROLOGUE) && (prologue_count == (prologue_chained ?
      POSITION_W'(0) : POSITION_W'(MUL_LATENCY + 1)));
  assign prologue_last = prologue_count == (prologue_chained ?
      POSITION_W'(CHAINED_PROLOGUE_CYCLES - 1) : POSITION_W'(PROLOGUE_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      prologue_count <= '0;
      prologue_chained <= 1'b0;
      row <= '0;
      position <= '0;
      column <= '0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (cmd_valid) begin
            state <= STATE_PROLOGUE;
            prologue_count <= '0;
            prologue_chained <= accept_chained;
          end
        end
        STATE_PROLOGUE: begin
          prologue_count <= prologue_count + 1'b1;
          if (prologue_last) begin
            state <= STATE_ROWS;
            row <= '0;
            position <= '0;
            column <= '0;
          end
        end
        STATE_ROWS: begin
          position <= position + 1'b1;
          if (column_read) begin
            column <= column_next;
          end
          if (last_position) begin
            position <= '0;
            column <= '0;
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

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_q <= cmd;
      issue_cols <= cmd.cols - WORD_COUNT_W'(cmd.narrow);
    end
  end

  // Operand reads
  always_comb begin
    mem_read_a = '0;
    mem_read_b = '0;
    mem_read_n = '0;
    if (state == STATE_PROLOGUE && prologue_count == '0 && !prologue_chained) begin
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
    if (below_read) begin
      mem_read_b.valid = 1'b1;
      mem_read_b.addr = cmd_q.b;
      mem_read_b.addr.offset = cmd_q.b.offset + BANK_ADDR_W'(issue_cols) - 1'b1;
    end
    if (prologue_first_m) begin
      mem_read_a.valid = 1'b1;
      mem_read_a.addr  = cmd_q.a;
    end
    if (column_read) begin
      mem_read_b.valid = 1'b1;
      mem_read_b.addr = cmd_q.b;
      mem_read_b.addr.offset = cmd_q.b.offset + BANK_ADDR_W'(column);
      mem_read_n.valid = 1'b1;
      mem_read_n.addr = cmd_q.n;
      mem_read_n.addr.offset = cmd_q.n.offset + BANK_ADDR_W'(column);
    end
    if (spare_read && !last_row) begin
      mem_read_a.valid = 1'b1;
      mem_read_a.addr = cmd_q.a;
      mem_read_a.addr.offset = cmd_q.a.offset + BANK_ADDR_W'(row) + 1'b1;
    end
  end

  // How the B word enters the a_i product of a column
  mont_ab_mode_e ab_mode;

  always_comb begin
    if (!cmd_q.square) begin
      ab_mode = AB_PLAIN;
    end else if (pair_read) begin
      ab_mode = AB_PAIR;
    end else if (column < low_cols) begin
      ab_mode = AB_ZERO;
    end else if (column == row) begin
      ab_mode = AB_PLAIN;
    end else if (column == row + 1'b1) begin
      ab_mode = AB_DOUBLE_FIRST;
    end else begin
      ab_mode = AB_DOUBLE;
    end
  end

  // Slot control, one cycle after the reads
  mont_slot_t slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
    end else begin
      slot_s1 <= '0;
      if (state == STATE_PROLOGUE && prologue_count == '0 && !prologue_chained) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind  <= SLOT_BETA;
      end
      if (prologue_first_m) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind  <= SLOT_FIRST_M;
      end
      if (column_read || spare_read) begin
        slot_s1.valid <= 1'b1;
        slot_s1.kind <= spare_read ? SLOT_SPARE : SLOT_COLUMN;
        slot_s1.ab_mode <= ab_mode;
        slot_s1.pair <= pair_read;
        slot_s1.col <= column;
        slot_s1.first_row <= (row == '0);
        slot_s1.last_row <= last_row;
        slot_s1.last_col <= column_read && (column_next >= issue_cols);
        slot_s1.narrow <= cmd_q.narrow;
        slot_s1.top_double <= cmd_q.square && (row < issue_cols);
        slot_s1.top_carry_in <= cmd_q.square && (row + 1'b1 < issue_cols);
        slot_s1.d <= cmd_q.d;
      end
    end
  end

  // Odd words of N for the column pairs, copied while row 0 reads every column
  logic copy_write;
  logic [WORD_W-1:0] copy_data;

  assign copy_write = slot_s1.valid && slot_s1.kind == SLOT_COLUMN && slot_s1.first_row
      && slot_s1.col[0] && cmd_q.square;

  arr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(COPY_DEPTH),
      .MACRO(1'b1)
  ) modulus_copy (
      .clk         (clk),
      .write_enable(copy_write),
      .write_addr  (slot_s1.col[COPY_ADDR_W:1]),
      .write_data  (mem_data_n),
      .read_enable (pair_read),
      .read_addr   (column[COPY_ADDR_W:1]),
      .read_data   (copy_data)
  );

  // Bit 63 of the previous column's B word, shifted into the doubled word
  logic b_previous_msb;

  always_ff @(posedge clk) begin
    if (slot_s1.valid && slot_s1.kind == SLOT_COLUMN) begin
      b_previous_msb <= mem_data_b[WORD_W-1];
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
          // A squaring row from row 1 on has no a_i term in column 0, and the last row has no
          // next row
          product_ab_issue = 1'b1;
          product_ab_operands = '{
              a: mem_data_a,
              b: (cmd_q.square || slot_s1.last_row) ? '0 : beta
          };
          product_mn_issue = 1'b1;
          product_mn_operands = '{a: t0_next, b: nprime};
        end
        default: begin
          product_ab_issue = 1'b1;
          product_mn_issue = 1'b1;
          product_mn_operands = '{a: m_current, b: mem_data_n};
          case (slot_s1.ab_mode)
            AB_DOUBLE_FIRST: begin
              product_ab_operands = '{a: a_current, b: {mem_data_b[WORD_W-2:0], 1'b0}};
            end
            AB_DOUBLE: begin
              product_ab_operands = '{a: a_current, b: {mem_data_b[WORD_W-2:0], b_previous_msb}};
            end
            AB_ZERO: begin
              product_ab_operands = '0;
            end
            AB_PAIR: begin
              product_ab_operands = '{a: m_current, b: copy_data};
            end
            default: begin
              product_ab_operands = '{a: a_current, b: mem_data_b};
            end
          endcase
        end
      endcase
    end
  end

  // Row registers: a and m change hands at the last slot of a row
  logic row_end_s1;
  logic first_m_s2;
  logic spare_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_end_s1 <= 1'b0;
      first_m_s2 <= 1'b0;
      spare_s2   <= 1'b0;
    end else begin
      row_end_s1 <= (state == STATE_ROWS) && last_position;
      first_m_s2 <= slot_s1.valid && slot_s1.kind == SLOT_FIRST_M;
      spare_s2   <= slot_s1.valid && slot_s1.kind == SLOT_SPARE;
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

  // 3 a_i for the top column of a squaring, formed a cycle after a_i is read
  always_ff @(posedge clk) begin
    if (first_m_s2) begin
      a_triple <= (WORD_W + 2)'(a_current) + (WORD_W + 2)'({a_current, 1'b0});
    end
    if (spare_s2) begin
      a_triple_next <= (WORD_W + 2)'(a_next) + (WORD_W + 2)'({a_next, 1'b0});
    end
    if (row_end_s1) begin
      a_triple <= a_triple_next;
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
  mont_slot_t slot_pipe[MUL_LATENCY];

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

  mont_slot_t slot_x;
  assign slot_x = slot_pipe[MUL_LATENCY-1];

  // Prologue and spare products
  always_ff @(posedge clk) begin
    if (slot_x.valid && slot_x.kind == SLOT_BETA) begin
      beta <= product_mn[WORD_W-1:0];
    end
    if (cmd_valid && cmd_ready && accept_chained) begin
      beta <= beta_chained;
    end
    if (slot_x.valid && slot_x.kind == SLOT_SPARE && slot_x.last_row) begin
      beta_chained <= product_mn[WORD_W-1:0];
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_chained_valid <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      beta_chained_valid <= 1'b0;
    end else if (slot_x.valid && slot_x.kind == SLOT_SPARE && slot_x.last_row) begin
      beta_chained_valid <= 1'b1;
    end
  end

  // Top column select: a_i times the top word of B, which is 0 or 1 in narrow mode. In a
  // squaring row below the top, the doubled top word also takes bit 63 of the word below it,
  // so a_i is taken 0 to 3 times. The top of the previous row and the select are added when
  // the last column is issued, which keeps the top stage at two words and a carry.
  logic [1:0] top_multiple;
  logic [WORD_W+1:0] top_select;
  logic [MONT_TOP_W-1:0] top_base;

  always_comb begin
    if (slot_s1.top_double) begin
      top_multiple = {b_top_bit, slot_s1.top_carry_in && b_below_msb};
    end else begin
      top_multiple = {1'b0, slot_s1.narrow && b_top_bit};
    end
    case (top_multiple)
      2'd1: top_select = (WORD_W + 2)'(a_current);
      2'd2: top_select = (WORD_W + 2)'({a_current, 1'b0});
      2'd3: top_select = a_triple;
      default: top_select = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (slot_s1.valid && slot_s1.kind == SLOT_COLUMN && slot_s1.last_col) begin
      top_base <= MONT_TOP_W'(top_select) + (slot_s1.first_row ? '0 : MONT_TOP_W'(top_word));
    end
  end

  // Columns, carries, the top stage and the accumulator
  logic column_busy;

  arr_pka_mont_column columns (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_read       (slot_pipe[MUL_LATENCY-2]),
      .slot_x          (slot_x),
      .product_ab_valid(product_ab_valid),
      .product_mn_valid(product_mn_valid),
      .product_ab      (product_ab),
      .product_mn      (product_mn),
      .top_base        (top_base),
      .t0_next         (t0_next),
      .top_word        (top_word),
      .top_msb         (top_msb),
      .busy            (column_busy),
      .mem_write       (mem_write)
  );

  assign busy = (state != STATE_IDLE) || slot_s1.valid || column_busy || top_read_s1
      || below_read_s1 || (|{slot_pipe[0].valid, slot_pipe[1].valid, slot_pipe[2].valid,
      slot_pipe[3].valid});

endmodule
