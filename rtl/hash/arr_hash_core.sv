// One SHA core running SHA-1, SHA-256, SHA-384 and SHA-512 at one round per cycle on a shared
// 64-bit datapath. The 32-bit algorithms use the low half of every word. h + K + W is added
// one round ahead and the rest of the round sum is kept in carry-save form until one split
// 64-bit carry-propagate add. The next block is loaded into shadow registers while the
// current one runs, so the feed-forward add and the first round's setup share one cycle.
module arr_hash_core
  import arr_hash_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Next block
    output logic                core_dispatch_request,
    output logic                core_dispatch_live,
    output logic                core_dispatch_running,
    output hash_job_t           core_dispatch_current,
    input  logic                dispatch_core_grant,
    input  hash_job_t           dispatch_core_job,
    // Shadow fill
    input  logic                loader_core_word_valid,
    input  logic        [  2:0] loader_core_word_index,
    input  logic        [127:0] loader_core_word,
    input  logic                loader_core_chain_valid,
    input  hash_words_t         loader_core_chain,
    input  logic                loader_core_done,
    // Chaining values and digests
    output logic                core_out_valid,
    input  logic                core_out_taken,
    output hash_out_t           core_out,
    output logic                core_busy
);

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_ROUND = 2'd1,
    PHASE_END   = 2'd2,
    PHASE_WAIT  = 2'd3
  } phase_e;

  typedef struct packed {
    logic [63:0] sum;
    logic [63:0] carry;
  } carry_save_t;

  // Datapath helpers
  function automatic carry_save_t csa(input logic [63:0] x, input logic [63:0] y,
                                      input logic [63:0] z);
    carry_save_t sum_carry;
    sum_carry.sum   = x ^ y ^ z;
    sum_carry.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return sum_carry;
  endfunction

  // The upper half is computed for both carries and picked by the lower half's carry, so the
  // path is one 32-bit add and a mux.
  function automatic logic [63:0] add_split(input logic [63:0] x, input logic [63:0] y,
                                            input logic is_wide);
    logic [32:0] low;
    logic [31:0] high_zero;
    logic [31:0] high_one;
    low       = {1'b0, x[31:0]} + {1'b0, y[31:0]};
    high_zero = x[63:32] + y[63:32];
    high_one  = x[63:32] + y[63:32] + 32'd1;
    if (!is_wide) return {32'h0, low[31:0]};
    return {low[32] ? high_one : high_zero, low[31:0]};
  endfunction

  function automatic logic [63:0] rotr(input logic [63:0] x, input int amount, input logic is_wide);
    logic [31:0] narrow;
    narrow = (x[31:0] >> amount) | (x[31:0] << (32 - amount));
    return is_wide ? ((x >> amount) | (x << (64 - amount))) : {32'h0, narrow};
  endfunction

  function automatic logic [63:0] rotl32(input logic [31:0] x, input int amount);
    return {32'h0, (x << amount) | (x >> (32 - amount))};
  endfunction

  function automatic logic [63:0] big_sigma0(input logic [63:0] x, input logic is_wide);
    if (is_wide) return rotr(x, 28, 1'b1) ^ rotr(x, 34, 1'b1) ^ rotr(x, 39, 1'b1);
    return rotr(x, 2, 1'b0) ^ rotr(x, 13, 1'b0) ^ rotr(x, 22, 1'b0);
  endfunction

  function automatic logic [63:0] big_sigma1(input logic [63:0] x, input logic is_wide);
    if (is_wide) return rotr(x, 14, 1'b1) ^ rotr(x, 18, 1'b1) ^ rotr(x, 41, 1'b1);
    return rotr(x, 6, 1'b0) ^ rotr(x, 11, 1'b0) ^ rotr(x, 25, 1'b0);
  endfunction

  function automatic logic [63:0] small_sigma0(input logic [63:0] x, input logic is_wide);
    if (is_wide) return rotr(x, 1, 1'b1) ^ rotr(x, 8, 1'b1) ^ (x >> 7);
    return rotr(x, 7, 1'b0) ^ rotr(x, 18, 1'b0) ^ {32'h0, x[31:0] >> 3};
  endfunction

  function automatic logic [63:0] small_sigma1(input logic [63:0] x, input logic is_wide);
    if (is_wide) return rotr(x, 19, 1'b1) ^ rotr(x, 61, 1'b1) ^ (x >> 6);
    return rotr(x, 17, 1'b0) ^ rotr(x, 19, 1'b0) ^ {32'h0, x[31:0] >> 10};
  endfunction

  // Outer HMAC block: the inner digest, the padding marker and the length of key block plus digest
  function automatic hash_block_t outer_block(input hash_alg_e alg, input hash_words_t digest);
    hash_block_t block;
    int unsigned words;
    unique case (alg)
      HASH_SHA1:   words = 5;
      HASH_SHA384: words = 6;
      default:     words = 8;
    endcase
    for (int i = 0; i < 16; i++) begin
      if (i < words) block[i] = digest[i];
      else if (i == words) block[i] = wide(alg) ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      else block[i] = '0;
    end
    block[15] = 64'({3'b0, block_bytes(alg)} + {4'b0, digest_bytes(alg)}) << 3;
    return block;
  endfunction

  // Control
  phase_e phase;
  logic [6:0] round;
  hash_job_t job;
  logic next_valid;
  hash_job_t next_job;
  logic shadow_ready;
  logic last_round;
  logic start;
  logic write_back;
  logic block_done;
  logic emit;

  hash_words_t state;
  hash_words_t chain;
  hash_block_t window;
  hash_words_t shadow_chain;
  hash_block_t shadow_block;
  logic [63:0] hkw;
  logic [63:0] schedule_pair;
  logic [63:0] constant_next;

  logic is_wide;
  logic is_sha1;

  assign is_wide = wide(job.alg);
  assign is_sha1 = (job.alg == HASH_SHA1);
  assign last_round = (phase == PHASE_ROUND) && (round == round_count(job.alg) - 7'd1);
  assign block_done = (phase == PHASE_END);

  // A block starts when its shadow is full. A continuation or outer block needs the held sum,
  // which exists only at the end of the current block or while waiting.
  always_comb begin
    start = 1'b0;
    if (next_valid && shadow_ready) begin
      unique case (phase)
        PHASE_IDLE: start = (next_job.source == SOURCE_TABLE);
        PHASE_END, PHASE_WAIT: start = 1'b1;
        default: start = 1'b0;
      endcase
    end
  end

  // The sum leaves for the chaining table unless the same core continues with the context
  assign write_back = block_done && (job.role == ROLE_DATA) &&
      !(next_valid && (next_job.source == SOURCE_CONTINUE));

  assign emit = block_done && (write_back || (job.role == ROLE_LAST) || (job.role == ROLE_OUTER));

  // A continuation is offered only with three rounds to go, because its grant takes two cycles
  // and must land before the end of the block.
  assign core_dispatch_request = !next_valid && (phase != PHASE_END);
  assign core_dispatch_live = (phase == PHASE_ROUND) || (phase == PHASE_WAIT);
  assign core_dispatch_running = (phase == PHASE_ROUND) && (round + 7'd3 < round_count(job.alg));
  assign core_dispatch_current = job;
  assign core_busy = (phase == PHASE_ROUND);

  // Feed-forward sum. In the wait phase the state is zero and the chain holds the sum.
  hash_words_t sum;
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      sum[i] = add_split(chain[i], state[i], is_wide);
    end
  end

  // Round
  logic [63:0] a, b, c, d, e, f, g;
  logic [63:0] operand_e1, operand_e2, operand_a1, operand_a2;
  logic [31:0] sha1_f;
  carry_save_t partial;
  carry_save_t e_tree;
  carry_save_t a_tree_1;
  carry_save_t a_tree_2;
  logic [63:0] round_a;
  logic [63:0] round_e;

  assign a = state[0];
  assign b = state[1];
  assign c = state[2];
  assign d = state[3];
  assign e = state[4];
  assign f = state[5];
  assign g = state[6];

  always_comb begin
    if (round < 7'd20) sha1_f = (b[31:0] & c[31:0]) | (~b[31:0] & d[31:0]);
    else if (round < 7'd40 || round >= 7'd60) sha1_f = b[31:0] ^ c[31:0] ^ d[31:0];
    else sha1_f = (b[31:0] & c[31:0]) | (b[31:0] & d[31:0]) | (c[31:0] & d[31:0]);

    if (is_sha1) begin
      operand_e1 = '0;
      operand_e2 = '0;
      operand_a1 = rotl32(a[31:0], 5);
      operand_a2 = {32'h0, sha1_f};
    end else begin
      operand_e1 = big_sigma1(e, is_wide);
      operand_e2 = (e & f) | (~e & g);
      operand_a1 = big_sigma0(a, is_wide);
      operand_a2 = (a & b) | (a & c) | (b & c);
    end

    partial  = csa(hkw, operand_e1, operand_e2);
    e_tree   = csa(partial.sum, partial.carry, d);
    a_tree_1 = csa(partial.sum, partial.carry, operand_a1);
    a_tree_2 = csa(a_tree_1.sum, a_tree_1.carry, operand_a2);
    round_a  = add_split(a_tree_2.sum, a_tree_2.carry, is_wide);
    round_e  = add_split(e_tree.sum, e_tree.carry, is_wide);
  end

  // Message schedule and the next round's h + K + W
  logic [63:0] schedule_word;
  carry_save_t schedule_tree;
  carry_save_t hkw_tree;
  logic [63:0] sha1_word;

  always_comb begin
    sha1_word = rotl32(window[13][31:0] ^ window[8][31:0] ^ window[2][31:0] ^ window[0][31:0], 1);
    schedule_tree =
        csa(small_sigma1(window[14], is_wide), small_sigma0(window[1], is_wide), schedule_pair);
    schedule_word = is_sha1 ? sha1_word :
        add_split(schedule_tree.sum, schedule_tree.carry, is_wide);
    hkw_tree = csa(is_sha1 ? d : g, constant_next, window[1]);
  end

  // First round of the next block. Its h and W0 may each still be a pair of addends.
  hash_words_t start_chain;
  hash_block_t start_block;
  logic start_wide;
  logic start_sha1;
  logic [63:0] start_h_first, start_h_second, start_w0_first, start_w0_second, start_w9;
  carry_save_t start_tree_1;
  carry_save_t start_tree_2;
  carry_save_t start_tree_3;
  carry_save_t start_pair_tree;
  logic [63:0] start_hkw;
  logic [63:0] start_pair;

  always_comb begin
    start_wide = wide(next_job.alg);
    start_sha1 = (next_job.alg == HASH_SHA1);
    start_chain = (next_job.source == SOURCE_CONTINUE) ? sum : shadow_chain;
    start_block = (next_job.source == SOURCE_OUTER) ? outer_block(next_job.alg, sum) : shadow_block;

    start_h_first = start_sha1 ? shadow_chain[4] : shadow_chain[7];
    start_h_second = '0;
    if (next_job.source == SOURCE_CONTINUE) begin
      start_h_first  = start_sha1 ? chain[4] : chain[7];
      start_h_second = start_sha1 ? state[4] : state[7];
    end
    start_w0_first  = shadow_block[0];
    start_w0_second = '0;
    start_w9        = shadow_block[9];
    if (next_job.source == SOURCE_OUTER) begin
      start_w0_first  = chain[0];
      start_w0_second = state[0];
      start_w9        = '0;
    end

    start_tree_1 = csa(start_h_first, start_h_second, round_constant(next_job.alg, 7'd0));
    start_tree_2 = csa(start_tree_1.sum, start_tree_1.carry, start_w0_first);
    start_tree_3 = csa(start_tree_2.sum, start_tree_2.carry, start_w0_second);
    start_hkw = add_split(start_tree_3.sum, start_tree_3.carry, start_wide);
    start_pair_tree = csa(start_w0_first, start_w0_second, start_w9);
    start_pair = add_split(start_pair_tree.sum, start_pair_tree.carry, start_wide);
  end

  // Phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      round <= '0;
      next_valid <= 1'b0;
      shadow_ready <= 1'b0;
      core_out_valid <= 1'b0;
    end else begin
      if (start) begin
        phase <= PHASE_ROUND;
        round <= '0;
      end else if (last_round) begin
        phase <= PHASE_END;
      end else if (phase == PHASE_ROUND) begin
        round <= round + 7'd1;
      end else if (block_done) begin
        phase <= (job.role == ROLE_INNER_LAST) ||
            (next_valid && next_job.source == SOURCE_CONTINUE) ? PHASE_WAIT : PHASE_IDLE;
      end

      if (start) begin
        next_valid <= 1'b0;
      end else if (dispatch_core_grant) begin
        next_valid <= 1'b1;
      end

      if (start) begin
        shadow_ready <= 1'b0;
      end else if (loader_core_done) begin
        shadow_ready <= 1'b1;
      end

      if (emit) begin
        core_out_valid <= 1'b1;
      end else if (core_out_taken) begin
        core_out_valid <= 1'b0;
      end
    end
  end

  // Working registers
  always_ff @(posedge clk) begin
    if (dispatch_core_grant) begin
      next_job <= dispatch_core_job;
    end

    if (loader_core_chain_valid) begin
      shadow_chain <= loader_core_chain;
    end
    if (loader_core_word_valid) begin
      if (wide(next_job.alg)) begin
        shadow_block[2*loader_core_word_index]   <= loader_core_word[127:64];
        shadow_block[2*loader_core_word_index+1] <= loader_core_word[63:0];
      end else begin
        for (int j = 0; j < 4; j++) begin
          shadow_block[4*loader_core_word_index[1:0]+j] <= {32'h0, loader_core_word[127-32*j-:32]};
        end
      end
    end

    if (start) begin
      job <= next_job;
      state <= start_chain;
      chain <= start_chain;
      window <= start_block;
      hkw <= start_hkw;
      schedule_pair <= start_pair;
      constant_next <= round_constant(next_job.alg, 7'd1);
    end else if (phase == PHASE_ROUND) begin
      state[0] <= round_a;
      state[1] <= a;
      state[2] <= is_sha1 ? rotl32(b[31:0], 30) : b;
      state[3] <= c;
      state[4] <= is_sha1 ? d : round_e;
      state[5] <= e;
      state[6] <= f;
      state[7] <= g;
      for (int i = 0; i < 15; i++) begin
        window[i] <= window[i+1];
      end
      window[15] <= schedule_word;
      hkw <= add_split(hkw_tree.sum, hkw_tree.carry, is_wide);
      schedule_pair <= add_split(window[1], window[10], is_wide);
      constant_next <= round_constant(job.alg, round + 7'd2);
    end else if (block_done) begin
      // Hold the sum for a continuation or outer block that is not loaded yet
      chain <= sum;
      state <= '0;
    end

    if (emit) begin
      core_out.result <= (job.role == ROLE_LAST) || (job.role == ROLE_OUTER);
      core_out.context_id <= job.context_id;
      core_out.alg <= job.alg;
      core_out.mode <= job.mode;
      core_out.words <= sum;
    end
  end

endmodule
