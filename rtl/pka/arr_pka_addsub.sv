// Multiprecision adder and shifter on the operand memory.
// A first pass reads X, Y and N one word each per cycle and keeps two candidates per word
// in a scratch RAM, for example X+Y and X+Y-N. A second pass copies the candidate chosen by
// the final carry and borrow to D. Both passes always run to the end, so the time depends
// only on the word count.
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
    output mem_write_t              mem_write
);

  localparam int unsigned SCRATCH_DEPTH = 256;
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
          case (phase)
            PHASE_X: phase <= PHASE_Y;
            PHASE_Y: phase <= PHASE_N;
            default: begin
              phase <= PHASE_X;
              word  <= word + 1'b1;
            end
          endcase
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

  // Word pipeline: X lands with the Y read, the first sum with the N read, the second after
  logic x_landing;
  logic y_landing;
  logic n_landing;
  logic [WORD_COUNT_W-1:0] word_y;
  logic [WORD_COUNT_W-1:0] word_n;
  logic [WORD_COUNT_W-1:0] word_second;
  logic second_valid;
  logic [WORD_W-1:0] x_word;
  logic [WORD_W-1:0] first_word;
  logic [WORD_W-1:0] second_word;
  logic first_carry;
  logic second_carry;
  logic all_equal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_landing <= 1'b0;
      y_landing <= 1'b0;
      n_landing <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      x_landing <= scan_read && phase == PHASE_X;
      y_landing <= scan_read && phase == PHASE_Y;
      n_landing <= scan_read && phase == PHASE_N;
      second_valid <= n_landing;
    end
  end

  assign scan_done = (state == STATE_SCAN) && (word == cmd_q.words) && !second_valid
      && !n_landing && !y_landing && !x_landing;

  // First stage: X with Y
  logic [  WORD_W:0] first_sum;
  logic [  WORD_W:0] second_sum;
  logic [WORD_W-1:0] y_operand;
  logic [WORD_W-1:0] x_operand;

  always_comb begin
    x_operand = (word_y < cmd_q.source_words) ? x_word : '0;
    y_operand = mem_data;
    case (cmd_q.op)
      ADD_OP_MODADD: first_sum = {1'b0, x_word} + {1'b0, y_operand} + (WORD_W + 1)'(first_carry);
      ADD_OP_MODSUB, ADD_OP_CMP:
      first_sum = {1'b0, x_word} - {1'b0, y_operand} - (WORD_W + 1)'(first_carry);
      ADD_OP_CONST: first_sum = (word_y == '0) ? (WORD_W + 1)'(cmd_q.imm) : '0;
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
      word_y <= word;
    end
    if (cmd_valid && cmd_ready) begin
      first_carry <= 1'b0;
      second_carry <= 1'b0;
      all_equal <= 1'b1;
    end
    if (y_landing) begin
      first_word <= first_sum[WORD_W-1:0];
      word_n <= word_y;
      if (cmd_q.op == ADD_OP_MODADD || cmd_q.op == ADD_OP_MODSUB || cmd_q.op == ADD_OP_CMP) begin
        first_carry <= first_sum[WORD_W];
      end
      if (x_word != y_operand) begin
        all_equal <= 1'b0;
      end
    end
    if (n_landing) begin
      second_word <= second_sum[WORD_W-1:0];
      word_second <= word_n;
      if (cmd_q.op == ADD_OP_MODADD || cmd_q.op == ADD_OP_MODSUB) begin
        second_carry <= second_sum[WORD_W];
      end
    end
  end

  // Second stage: the candidate corrected by N
  always_comb begin
    if (cmd_q.op == ADD_OP_MODADD) begin
      second_sum = {1'b0, first_word} - {1'b0, mem_data} - (WORD_W + 1)'(second_carry);
    end else begin
      second_sum = {1'b0, first_word} + {1'b0, mem_data} + (WORD_W + 1)'(second_carry);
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

  // Scratch: word j keeps the first candidate at 2j and the second at 2j+1
  logic scratch_write;
  logic [SCRATCH_ADDR_W-1:0] scratch_write_addr;
  logic [WORD_W-1:0] scratch_write_data;
  logic scratch_read;
  logic [WORD_W-1:0] scratch_data;
  logic select_landing;
  logic [WORD_COUNT_W-1:0] select_word_q;

  // The first candidate is written as the N word lands, the second a cycle later
  always_comb begin
    scratch_write = 1'b0;
    scratch_write_addr = '0;
    scratch_write_data = first_word;
    if (n_landing) begin
      scratch_write = 1'b1;
      scratch_write_addr = {word_n, 1'b0};
    end else if (second_valid) begin
      scratch_write = 1'b1;
      scratch_write_addr = {word_second, 1'b1};
      scratch_write_data = second_word;
    end
  end

  assign scratch_read = (state == STATE_SELECT);

  arr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SCRATCH_DEPTH)
  ) scratch (
      .clk         (clk),
      .write_enable(scratch_write),
      .write_addr  (scratch_write_addr),
      .write_data  (scratch_write_data),
      .read_enable (scratch_read),
      .read_addr   ({select_word, choose_second}),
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
    end
  end

  always_comb begin
    mem_write = '0;
    mem_write.valid = select_landing;
    mem_write.addr = cmd_q.d;
    mem_write.addr.offset = cmd_q.d.offset + BANK_ADDR_W'(select_word_q);
    mem_write.data = scratch_data;
  end

  assign busy = (state != STATE_IDLE) || select_landing;

endmodule
