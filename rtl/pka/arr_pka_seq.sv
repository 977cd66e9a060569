// Microcode sequencer of the PKA.
// It steps through the routine ROM one instruction a cycle, holding an instruction until
// the unit it needs can take it. Loops close without a branch instruction: the instruction
// at a loop's end jumps back while the count lasts, so nested loops may share an end. Calls
// and loops have their own small stacks, and an overflow stops the routine with an error.
// For the ECC ladder a swap bit taken from the scalar flips slot bit 3 of every table-bank
// operand, so the two ladder points trade places without any data moving. An ECC product
// can run on lane 1 beside a product on lane 0, with its operands named as they are.
module arr_pka_seq
  import arr_pka_pkg::*;
  import arr_pka_ucode_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start_valid,
    output logic                      start_ready,
    input  seq_start_t                start,
    output logic                      done_valid,
    output halt_status_e              done_status,
    output logic                      done_error,
    output logic         [       1:0] lane_cmd_valid,
    input  logic         [       1:0] lane_cmd_ready,
    output mont_cmd_t                 lane_cmd      [2],
    input  logic         [       1:0] lane_busy,
    output logic                      add_cmd_valid,
    input  logic                      add_cmd_ready,
    output add_cmd_t                  add_cmd,
    input  logic                      add_busy,
    input  add_flags_t                add_flags,
    output mem_read_t                 mem_read,
    input  logic         [WORD_W-1:0] mem_data
);

  typedef struct packed {
    logic [PC_W-1:0]         start_pc;
    logic [PC_W-1:0]         end_pc;
    logic [LOOP_COUNT_W-1:0] count;
  } loop_entry_t;

  localparam int unsigned LOOP_PTR_W = $clog2(LOOP_DEPTH + 1);
  localparam int unsigned CALL_PTR_W = $clog2(CALL_DEPTH + 1);
  localparam int unsigned LOOP_INDEX_W = $clog2(LOOP_DEPTH);
  localparam int unsigned CALL_INDEX_W = $clog2(CALL_DEPTH);

  logic running;
  logic [PC_W-1:0] pc;
  logic [WORD_COUNT_W-1:0] job_half_words;
  logic [2:0] job_slot_shift;
  logic [2:0] job_table_shift;
  instr_t instr;

  loop_entry_t loop_stack[LOOP_DEPTH];
  logic [LOOP_PTR_W-1:0] loop_depth;
  logic [PC_W-1:0] call_stack[CALL_DEPTH];
  logic [CALL_PTR_W-1:0] call_depth;

  logic [WORD_W-1:0] exponent[2];
  logic [WORD_COUNT_W-1:0] exponent_index;
  logic [LOOP_COUNT_W-1:0] exponent_bits;
  logic [1:0] exponent_load_step;
  logic swap;

  assign instr = ucode_rom(pc);

  // Sizes
  function automatic logic [WORD_COUNT_W-1:0] size_words(input size_e size,
                                                         input logic [WORD_COUNT_W-1:0] half);
    case (size)
      SIZE_HALF: return half;
      SIZE_HALF_LAZY: return half + 1'b1;
      SIZE_FULL: return {half[WORD_COUNT_W-2:0], 1'b0};
      SIZE_FULL_LAZY: return {half[WORD_COUNT_W-2:0], 1'b1};
      SIZE_FULL_WIDE: return {half[WORD_COUNT_W-2:0], 1'b0} + WORD_COUNT_W'(2);
      default: return WORD_COUNT_W'(1);
    endcase
  endfunction

  logic [WORD_COUNT_W-1:0] rows_words;
  logic [WORD_COUNT_W-1:0] cols_words;

  assign rows_words = size_words(instr.rows, job_half_words);
  assign cols_words = size_words(instr.cols, job_half_words);

  // Operand addresses; lane 1 of a dual instruction uses the other side
  function automatic word_addr_t operand_addr(input operand_t operand, input logic flip,
                                              input logic [2:0] slot_shift,
                                              input logic [2:0] table_shift, input logic swap_bit);
    word_addr_t addr;
    addr.bank = {operand.bank.side ^ flip, operand.bank.kind};
    if (operand.bank.kind == KIND_TABLE) begin
      addr.offset = BANK_ADDR_W'(operand.slot ^ {swap_bit, 3'b000}) << table_shift;
    end else begin
      addr.offset = BANK_ADDR_W'(operand.slot) << slot_shift;
    end
    return addr;
  endfunction

  // Product chains. Each lane remembers its last product's result until an adder operation,
  // a lone lane 1 product or a product without it may have written memory.
  logic [1:0] chain_valid;
  word_addr_t chain_d[2];
  word_addr_t chain_nprime[2];
  logic [WORD_COUNT_W-1:0] chain_cols[2];
  logic [1:0] chain_narrow;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      operand_t a_operand;
      logic flip;
      a_operand = instr.a;
      if (instr.opcode == OP_MULW) begin
        a_operand.slot = exponent[lane][WORD_W-1-:WINDOW_W];
      end
      flip = (lane == 1) && (instr.opcode != OP_MULB);
      lane_cmd[lane].a = operand_addr(a_operand, flip, job_slot_shift, job_table_shift, swap);
      lane_cmd[lane].b = operand_addr(instr.b, flip, job_slot_shift, job_table_shift, swap);
      lane_cmd[lane].n = operand_addr(instr.n, flip, job_slot_shift, job_table_shift, swap);
      lane_cmd[lane].d = operand_addr(instr.d, flip, job_slot_shift, job_table_shift, swap);
      lane_cmd[lane].nprime = lane_cmd[lane].n;
      lane_cmd[lane].nprime.offset = lane_cmd[lane].n.offset
          + (BANK_ADDR_W'(1) << job_slot_shift) - 1'b1;
      lane_cmd[lane].rows = rows_words;
      lane_cmd[lane].cols = cols_words;
      lane_cmd[lane].narrow = (instr.cols == SIZE_HALF_LAZY) || (instr.cols == SIZE_FULL_LAZY);
      lane_cmd[lane].square = (instr.opcode == OP_SQR);
      lane_cmd[lane].chained = chain_valid[lane] && (lane_cmd[lane].b == chain_d[lane])
          && (lane_cmd[lane].nprime == chain_nprime[lane])
          && (lane_cmd[lane].cols == chain_cols[lane])
          && (lane_cmd[lane].narrow == chain_narrow[lane]);
    end
  end

  always_comb begin
    add_cmd = '0;
    case (instr.opcode)
      OP_MODADD: add_cmd.op = ADD_OP_MODADD;
      OP_MODSUB: add_cmd.op = ADD_OP_MODSUB;
      OP_CMP: add_cmd.op = ADD_OP_CMP;
      OP_CONST: add_cmd.op = ADD_OP_CONST;
      OP_SHR1: add_cmd.op = ADD_OP_SHR1;
      OP_SHL1: add_cmd.op = ADD_OP_SHL1;
      default: add_cmd.op = ADD_OP_COPY;
    endcase
    add_cmd.x = operand_addr(instr.a, 1'b0, job_slot_shift, job_table_shift, swap);
    add_cmd.y = operand_addr(instr.b, 1'b0, job_slot_shift, job_table_shift, swap);
    add_cmd.n = operand_addr(instr.n, 1'b0, job_slot_shift, job_table_shift, swap);
    add_cmd.d = operand_addr(instr.d, 1'b0, job_slot_shift, job_table_shift, swap);
    if (instr.opcode == OP_SHR1) begin
      add_cmd.y = add_cmd.x;
      add_cmd.y.offset = add_cmd.x.offset + 1'b1;
    end
    if (instr.opcode == OP_SHL1) begin
      add_cmd.y = add_cmd.x;
      add_cmd.y.offset = add_cmd.x.offset - 1'b1;
    end
    add_cmd.words = cols_words;
    add_cmd.source_words = rows_words;
    add_cmd.imm = instr.imm;
  end

  // Issue conditions
  logic is_multiply;
  logic is_adder;
  logic lanes_ready;
  logic lanes_idle;
  logic can_issue;
  logic condition;

  // A product on lane 0 alone waits until lane 1 has written its last result, and a product
  // on lane 1 alone needs lane 1 idle. A lane 1 product therefore starts exactly one cycle
  // after the lane 0 product it is paired with, and the microcode places each pair's B and N
  // operands and results in four different banks for that offset.
  logic lane1_issue;

  assign is_multiply = (instr.opcode inside {OP_MUL, OP_MULW, OP_SQR});
  assign is_adder = (instr.opcode inside {OP_MODADD, OP_MODSUB, OP_CMP, OP_COPY, OP_CONST,
                                          OP_SHR1, OP_SHL1});
  assign lanes_ready = lane_cmd_ready[0] && (instr.dual ? lane_cmd_ready[1] : !lane_busy[1]);
  assign lanes_idle = !(|lane_busy);
  assign lane1_issue = !lane_busy[1] && !add_busy;

  always_comb begin
    case (instr.opcode)
      OP_MUL, OP_MULW, OP_SQR: can_issue = lanes_ready && !add_busy;
      OP_MULB: can_issue = lane1_issue;
      OP_MODADD, OP_MODSUB, OP_CMP, OP_COPY, OP_CONST, OP_SHR1, OP_SHL1:
      can_issue = lanes_idle && add_cmd_ready;
      OP_EXPLOAD: can_issue = (&lane_cmd_ready) && !add_busy && (exponent_load_step == 2'd2);
      OP_BRANCH, OP_HALT: can_issue = lanes_idle && !add_busy;
      default: can_issue = 1'b1;
    endcase
  end

  always_comb begin
    case (instr.cond)
      COND_EQUAL: condition = add_flags.equal;
      COND_NOT_EQUAL: condition = !add_flags.equal;
      COND_LESS: condition = add_flags.less;
      COND_NOT_LESS: condition = !add_flags.less;
      COND_EXP_SET: condition = exponent[0][WORD_W-1];
      COND_EXP_CLEAR: condition = !exponent[0][WORD_W-1];
      default: condition = 1'b1;
    endcase
  end

  logic step;
  assign step = running && can_issue;
  assign lane_cmd_valid[0] = running && is_multiply && lanes_ready && !add_busy;
  assign lane_cmd_valid[1] = (lane_cmd_valid[0] && instr.dual)
      || (running && instr.opcode == OP_MULB && lane1_issue);
  assign add_cmd_valid = running && is_adder && lanes_idle && add_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid <= '0;
    end else if (start_valid && start_ready) begin
      chain_valid <= '0;
    end else if (step && is_multiply) begin
      chain_valid <= {instr.dual, 1'b1};
    end else if (step && (is_adder || instr.opcode == OP_MULB)) begin
      chain_valid <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step && is_multiply) begin
      for (int lane = 0; lane < 2; lane++) begin
        chain_d[lane] <= lane_cmd[lane].d;
        chain_nprime[lane] <= lane_cmd[lane].nprime;
        chain_cols[lane] <= lane_cmd[lane].cols;
        chain_narrow[lane] <= lane_cmd[lane].narrow;
      end
    end
  end

  // Exponent words, one side per cycle
  always_comb begin
    mem_read = '0;
    if (running && instr.opcode == OP_EXPLOAD && exponent_load_step == 2'd0) begin
      mem_read.valid = (&lane_cmd_ready) && !add_busy;
      mem_read.addr = operand_addr(instr.a, 1'b0, job_slot_shift, job_table_shift, swap);
      mem_read.addr.offset = mem_read.addr.offset + BANK_ADDR_W'(exponent_index);
    end
    if (running && instr.opcode == OP_EXPLOAD && exponent_load_step == 2'd1) begin
      mem_read.valid = 1'b1;
      mem_read.addr = operand_addr(instr.a, 1'b1, job_slot_shift, job_table_shift, swap);
      mem_read.addr.offset = mem_read.addr.offset + BANK_ADDR_W'(exponent_index);
    end
  end

  // Leading zeros of the public exponent
  logic [5:0] leading_zeros;

  always_comb begin
    leading_zeros = 6'd63;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (exponent[0][bit_index]) begin
        leading_zeros = 6'(WORD_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_load_step <= '0;
    end else if (running && instr.opcode == OP_EXPLOAD) begin
      if (exponent_load_step == 2'd0 && mem_read.valid) begin
        exponent_load_step <= 2'd1;
      end else if (exponent_load_step == 2'd1) begin
        exponent_load_step <= 2'd2;
      end else if (exponent_load_step == 2'd2) begin
        exponent_load_step <= 2'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running && instr.opcode == OP_EXPLOAD && exponent_load_step == 2'd1) begin
      exponent[0] <= mem_data;
    end
    if (running && instr.opcode == OP_EXPLOAD && exponent_load_step == 2'd2) begin
      exponent[1] <= mem_data;
    end
    if (step) begin
      case (instr.opcode)
        OP_EXPINIT: exponent_index <= cols_words - 1'b1;
        OP_EXPLOAD: exponent_index <= exponent_index - 1'b1;
        OP_EXPNORM: begin
          exponent[0]   <= (exponent[0] << leading_zeros) << 1;
          exponent_bits <= LOOP_COUNT_W'(6'd63 - leading_zeros);
        end
        OP_EXPSHIFT: begin
          exponent[0] <= exponent[0] << 1;
          exponent[1] <= exponent[1] << 1;
        end
        OP_MULW: begin
          exponent[0] <= exponent[0] << WINDOW_W;
          exponent[1] <= exponent[1] << WINDOW_W;
        end
        OP_LADDER: begin
          if (instr.imm[0]) begin
            exponent[0] <= exponent[0] << 1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Ladder swap bit: the next scalar bit with imm 1, cleared with imm 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap <= 1'b0;
    end else if (start_valid && start_ready) begin
      swap <= 1'b0;
    end else if (step && instr.opcode == OP_LADDER) begin
      swap <= instr.imm[0] && exponent[0][WORD_W-1];
    end
  end

  // Program counter, loops and calls
  logic [LOOP_COUNT_W-1:0] loop_count;
  loop_entry_t loop_top;
  loop_entry_t loop_below;
  logic stack_error;
  logic [PC_W-1:0] pc_next;

  always_comb begin
    case (instr.count_source)
      COUNT_SIZE: loop_count = LOOP_COUNT_W'(cols_words);
      COUNT_EXP_BITS: loop_count = exponent_bits;
      default: loop_count = LOOP_COUNT_W'(instr.imm);
    endcase
  end

  assign loop_top   = loop_stack[LOOP_INDEX_W'(loop_depth-1'b1)];
  assign loop_below = loop_stack[LOOP_INDEX_W'(loop_depth-2'd2)];

  always_comb begin
    stack_error = 1'b0;
    case (instr.opcode)
      OP_LOOP: stack_error = (loop_depth == LOOP_PTR_W'(LOOP_DEPTH)) && (loop_count != '0);
      OP_CALL: stack_error = (call_depth == CALL_PTR_W'(CALL_DEPTH));
      OP_RET:  stack_error = (call_depth == '0);
      default: stack_error = 1'b0;
    endcase
  end

  // Next instruction; an inner loop that runs out at a shared end also closes the outer one
  logic loop_push;
  logic loop_count_top;
  logic loop_count_below;
  logic [1:0] loop_pops;

  always_comb begin
    pc_next = pc + 1'b1;
    loop_push = 1'b0;
    loop_count_top = 1'b0;
    loop_count_below = 1'b0;
    loop_pops = 2'd0;
    case (instr.opcode)
      OP_LOOP: begin
        if (loop_count == '0) begin
          pc_next = instr.target + 1'b1;
        end else begin
          loop_push = 1'b1;
        end
      end
      OP_CALL: pc_next = instr.target;
      OP_RET:  pc_next = call_stack[CALL_INDEX_W'(call_depth-1'b1)];
      OP_BRANCH: begin
        if (condition) begin
          pc_next = instr.target;
        end
      end
      default: begin
      end
    endcase
    if (loop_depth != '0 && pc == loop_top.end_pc && instr.opcode != OP_LOOP) begin
      if (loop_top.count > LOOP_COUNT_W'(1)) begin
        loop_count_top = 1'b1;
        pc_next = loop_top.start_pc;
      end else if (loop_depth > LOOP_PTR_W'(1) && pc == loop_below.end_pc) begin
        if (loop_below.count > LOOP_COUNT_W'(1)) begin
          loop_count_below = 1'b1;
          loop_pops = 2'd1;
          pc_next = loop_below.start_pc;
        end else begin
          loop_pops = 2'd2;
        end
      end else begin
        loop_pops = 2'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      pc <= '0;
      loop_depth <= '0;
      call_depth <= '0;
      done_valid <= 1'b0;
      done_status <= HALT_OK;
      done_error <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (start_valid && start_ready) begin
        running <= 1'b1;
        pc <= start.entry;
        loop_depth <= '0;
        call_depth <= '0;
      end
      if (step && stack_error) begin
        running <= 1'b0;
        done_valid <= 1'b1;
        done_status <= HALT_FAULT;
        done_error <= 1'b1;
      end else if (step) begin
        pc <= pc_next;
        if (instr.opcode == OP_HALT) begin
          running <= 1'b0;
          done_valid <= 1'b1;
          done_status <= halt_status_e'(instr.imm[1:0]);
          done_error <= 1'b0;
        end
        if (instr.opcode == OP_CALL) begin
          call_depth <= call_depth + 1'b1;
        end
        if (instr.opcode == OP_RET) begin
          call_depth <= call_depth - 1'b1;
        end
        if (loop_push) begin
          loop_depth <= loop_depth + 1'b1;
        end else begin
          loop_depth <= loop_depth - LOOP_PTR_W'(loop_pops);
        end
      end
    end
  end

  // Stack contents and job sizes
  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      job_half_words  <= start.half_words;
      job_slot_shift  <= start.slot_shift;
      job_table_shift <= start.table_shift;
    end
    if (step && !stack_error) begin
      if (instr.opcode == OP_CALL) begin
        call_stack[CALL_INDEX_W'(call_depth)] <= pc + 1'b1;
      end
      if (loop_push) begin
        loop_stack[LOOP_INDEX_W'(loop_depth)] <= '{
            start_pc: pc + 1'b1,
            end_pc: instr.target,
            count: loop_count
        };
      end
      if (loop_count_top) begin
        loop_stack[LOOP_INDEX_W'(loop_depth-1'b1)].count <= loop_top.count - 1'b1;
      end
      if (loop_count_below) begin
        loop_stack[LOOP_INDEX_W'(loop_depth-2'd2)].count <= loop_below.count - 1'b1;
      end
    end
  end

  assign start_ready = !running;

endmodule
