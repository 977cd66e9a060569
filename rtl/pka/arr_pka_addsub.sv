// Multiprecision adder and shifter on the operand memory.
// A first pass reads X, Y and N and keeps two candidates per word in a scratch RAM, for
// example X+Y and X+Y-N. A second pass copies the candidate chosen by the final carry and
// borrow to D. When X, Y and N of a modular operation sit in three different banks, or X is
// Y and N sits apart, the first pass reads a word of each every cycle on its own ports, and
// otherwise it reads one word a cycle in turn. Copies and constants read only X, one word a
// cycle. Both passes always run to the end, so the time depends only on the word count and
// the operand placement.
module arr_pka_addsub
  import arr_pka_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  add_cmd_t                cmd,
    output logic                    busy,
    output add_flags_t              flags,
    output mem_read_t               mem_read,
    input  logic       [WORD_W-1:0] mem_data,
    output mem_read_t               mem_read_y,
    input  logic       [WORD_W-1:0] mem_data_y,
    output mem_read_t               mem_read_n,
    input  logic       [WORD_W-1:0] mem_data_n,
    output mem_write_t              mem_write
);

  localparam int unsigned SCRATCH_DEPTH = 128;
  localparam int unsigned SCRATCH_ADDR_W = $clog2(SCRATCH_DEPTH);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_SCAN,
    STATE_SELECT
  } state_e;

  typedef enum logic [1:0] {
    PHASE_X,
    PHASE_Y,
    PHASE_N
  } phase_e;

  state_e state;
  phase_e phase;
  add_cmd_t cmd_q;
  logic [WORD_COUNT_W-1:0] word;
  logic [WORD_COUNT_W-1:0] select_word;
  logic scan_done;
  logic choose_second;
  logic wide;
  logic same;
  logic modular;
  logic single;

  // Read width, from the held command
  assign same = (cmd_q.x == cmd_q.y);
  assign modular = (cmd_q.op == ADD_OP_MODADD || cmd_q.op == ADD_OP_MODSUB
      || cmd_q.op == ADD_OP_CMP);
  assign single = (cmd_q.op == ADD_OP_COPY || cmd_q.op == ADD_OP_CONST);
  assign wide = single || (modular && cmd_q.x.bank != cmd_q.n.bank && (same
      || (cmd_q.x.bank != cmd_q.y.bank && cmd_q.y.bank != cmd_q.n.bank)));

  // Pass control
  assign cmd_ready = (state == STATE_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      phase <= PHASE_X;
      word <= '0;
      select_word <= '0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (cmd_valid) begin
            state <= STATE_SCAN;
            phase <= PHASE_X;
            word  <= '0;
          end
        end
        STATE_SCAN: begin
          if (wide) begin
            if (word != cmd_q.words) begin
              word <= word + 1'b1;
            end
          end else begin
            case (phase)
              PHASE_X: phase <= PHASE_Y;
              PHASE_Y: phase <= PHASE_N;
              default: begin
                phase <= PHASE_X;
                word  <= word + 1'b1;
              end
            endcase
          end
          if (scan_done) begin
            state <= (cmd_q.op == ADD_OP_CMP) ? STATE_IDLE : STATE_SELECT;
            select_word <= '0;
          end
        end
        STATE_SELECT: begin
          select_word <= select_word + 1'b1;
          if (select_word == cmd_q.words - 1'b1) begin
            state <= STATE_IDLE;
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
    end
  end

  // Operand reads, X then Y then N for every word
  logic scan_read;

  assign scan_read = (state == STATE_SCAN) && (word < cmd_q.words);

  always_comb begin
    mem_read_y = '0;
    mem_read_y.valid = scan_read && wide && !same && !single;
    mem_read_y.addr = cmd_q.y;
    mem_read_y.addr.offset = cmd_q.y.offset + BANK_ADDR_W'(word);
    mem_read_n = '0;
    mem_read_n.valid = scan_read && wide && !single;
    mem_read_n.addr = cmd_q.n;
    mem_read_n.addr.offset = cmd_q.n.offset + BANK_ADDR_W'(word);
  end

  always_comb begin
    mem_read = '0;
    mem_read.valid = scan_read;
    case (phase)
      PHASE_X: begin
        mem_read.addr = cmd_q.x;
        mem_read.addr.offset = cmd_q.x.offset + BANK_ADDR_W'(word);
      end
      PHASE_Y: begin
        mem_read.addr = cmd_q.y;
        mem_read.addr.offset = cmd_q.y.offset + BANK_ADDR_W'(word);
      end
      default: begin
        mem_read.addr = cmd_q.n;
        mem_read.addr.offset = cmd_q.n.offset + BANK_ADDR_W'(word);
      end
    endcase
  end

  // Word pipeline: X lands with the Y read, the first sum with the N read, the second after.
  // A wide pass lands all three words together and forms the second sum a cycle later.
  logic x_landing;
  logic y_landing;
  logic n_landing;
  logic wide_landing;
  logic wide_second;
  logic first_stage;
  logic second_stage;
  logic [WORD_COUNT_W-1:0] read_word;
  logic [WORD_COUNT_W-1:0] word_y;
  logic [WORD_COUNT_W-1:0] word_n;
  logic [WORD_COUNT_W-1:0] word_second;
  logic second_valid;
  logic [WORD_W-1:0] x_word;
  logic [WORD_W-1:0] n_word;
  logic [WORD_W-1:0] first_word;
  logic [WORD_W-1:0] first_word_q;
  logic [WORD_W-1:0] second_word;
  logic first_carry;
  logic second_carry;
  logic all_equal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_landing <= 1'b0;
      y_landing <= 1'b0;
      n_landing <= 1'b0;
      wide_landing <= 1'b0;
      wide_second <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      x_landing <= scan_read && !wide && phase == PHASE_X;
      y_landing <= scan_read && !wide && phase == PHASE_Y;
      n_landing <= scan_read && !wide && phase == PHASE_N;
      wide_landing <= scan_read && wide;
      wide_second <= wide_landing;
      second_valid <= second_stage;
    end
  end

  assign first_stage  = y_landing || wide_landing;
  assign second_stage = n_landing || wide_second;

  always_ff @(posedge clk) begin
    if (scan_read) begin
      read_word <= word;
    end
  end

  assign scan_done = (state == STATE_SCAN) && (word == cmd_q.words) && !second_valid
      && !n_landing && !y_landing && !x_landing && !wide_landing && !wide_second;

  // First stage: X with Y
  logic [WORD_W:0] first_sum;
  logic [WORD_W:0] second_sum;
  logic [WORD_W-1:0] x_value;
  logic [WORD_W-1:0] y_operand;
  logic [WORD_W-1:0] x_operand;
  logic [WORD_W-1:0] n_operand;
  logic [WORD_COUNT_W-1:0] landing_word;

  assign x_value = wide ? mem_data : x_word;
  assign n_operand = wide ? n_word : mem_data;
  assign landing_word = wide ? read_word : word_y;

  always_comb begin
    x_operand = (landing_word < cmd_q.source_words) ? x_value : '0;
    y_operand = (wide && !same) ? mem_data_y : mem_data;
    case (cmd_q.op)
      ADD_OP_MODADD: first_sum = {1'b0, x_value} + {1'b0, y_operand} + (WORD_W + 1)'(first_carry);
      ADD_OP_MODSUB, ADD_OP_CMP:
      first_sum = {1'b0, x_value} - {1'b0, y_operand} - (WORD_W + 1)'(first_carry);
      ADD_OP_CONST: first_sum = (landing_word == '0) ? (WORD_W + 1)'(cmd_q.imm) : '0;
      ADD_OP_SHR1: begin
        if (word_y == cmd_q.words - 1'b1) begin
          first_sum = {2'b0, x_word[WORD_W-1:1]};
        end else begin
          first_sum = {1'b0, y_operand[0], x_word[WORD_W-1:1]};
        end
      end
      ADD_OP_SHL1: begin
        if (word_y == '0) begin
          first_sum = {x_word, 1'b0};
        end else begin
          first_sum = {x_word, y_operand[WORD_W-1]};
        end
      end
      default: first_sum = {1'b0, x_operand};
    endcase
  end

  always_ff @(posedge clk) begin
    if (x_landing) begin
      x_word <= mem_data;
      word_y <= read_word;
    end
    if (cmd_valid && cmd_ready) begin
      first_carry <= 1'b0;
      second_carry <= 1'b0;
      all_equal <= 1'b1;
    end
    if (first_stage) begin
      first_word <= first_sum[WORD_W-1:0];
      word_n <= wide ? read_word : word_y;
      n_word <= mem_data_n;
      if (cmd_q.op == ADD_OP_MODADD || cmd_q.op == ADD_OP_MODSUB || cmd_q.op == ADD_OP_CMP) begin
        first_carry <= first_sum[WORD_W];
      end
      if (x_value != y_operand) begin
        all_equal <= 1'b0;
      end
    end
    if (second_stage) begin
      second_word  <= second_sum[WORD_W-1:0];
      first_word_q <= first_word;
      word_second  <= word_n;
      if (cmd_q.op == ADD_OP_MODADD || cmd_q.op == ADD_OP_MODSUB) begin
        second_carry <= second_sum[WORD_W];
      end
    end
  end

  // Second stage: the candidate corrected by N
  always_comb begin
    if (cmd_q.op == ADD_OP_MODADD) begin
      second_sum = {1'b0, first_word} - {1'b0, n_operand} - (WORD_W + 1)'(second_carry);
    end else begin
      second_sum = {1'b0, first_word} + {1'b0, n_operand} + (WORD_W + 1)'(second_carry);
    end
  end

  // A sum at or above N takes the corrected word, and so does a negative difference
  always_comb begin
    case (cmd_q.op)
      ADD_OP_MODADD: choose_second = first_carry || !second_carry;
      ADD_OP_MODSUB: choose_second = first_carry;
      default: choose_second = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags <= '0;
    end else if (scan_done && cmd_q.op == ADD_OP_CMP) begin
      flags.equal <= all_equal;
      flags.less  <= first_carry;
    end
  end

  // Scratch: one row per word, the second candidate above the first, written together
  logic scratch_write;
  logic [2*WORD_W-1:0] scratch_row;
  logic scratch_read;
  logic [2*WORD_W-1:0] scratch_data;
  logic select_landing;
  logic select_second;
  logic [WORD_COUNT_W-1:0] select_word_q;

  assign scratch_write = second_valid;
  assign scratch_row   = {second_word, first_word_q};
  assign scratch_read  = (state == STATE_SELECT);

  arr_ram_1r1w #(
      .WIDTH(2 * WORD_W),
      .DEPTH(SCRATCH_DEPTH)
  ) scratch (
      .clk         (clk),
      .write_enable(scratch_write),
      .write_addr  (SCRATCH_ADDR_W'(word_second)),
      .write_data  (scratch_row),
      .read_enable (scratch_read),
      .read_addr   (SCRATCH_ADDR_W'(select_word)),
      .read_data   (scratch_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_landing <= 1'b0;
    end else begin
      select_landing <= scratch_read;
    end
  end

  always_ff @(posedge clk) begin
    if (scratch_read) begin
      select_word_q <= select_word;
      select_second <= choose_second;
    end
  end

  always_comb begin
    mem_write = '0;
    mem_write.valid = select_landing;
    mem_write.addr = cmd_q.d;
    mem_write.addr.offset = cmd_q.d.offset + BANK_ADDR_W'(select_word_q);
    mem_write.data = select_second ? scratch_data[2*WORD_W-1:WORD_W] : scratch_data[WORD_W-1:0];
  end

  assign busy = (state != STATE_IDLE) || select_landing;

endmodule
