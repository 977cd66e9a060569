// Poly1305 for the lane: block i of a packet goes to accumulator i mod 5, which computes
// h * r^5 + m on one shared six-stage multiplier, so each accumulator has a block in flight
// at most every 7 cycles and the five together take five blocks per 7 cycles. After the
// length block the accumulators are folded with r^5 down to r^1, and the final stage sums
// them, reduces and adds s. The powers of r of a packet are made on the same multiplier
// from its key, in one of two sets, while the previous packet still runs.
module arr_chacha_poly (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    output logic                             in_ready,
    input  arr_chacha_pkg::poly_op_t         in_op,
    output logic                             out_valid,
    output logic                     [127:0] out_tag
);

  import arr_chacha_pkg::*;

  localparam int unsigned STEP_W = 3;
  localparam logic [STEP_W-1:0] STEP_DONE = STEP_W'(POWERS + 1);

  // Power sets, r^1 to r^5 at index 0 to 4
  poly_value_t power[POWER_SETS][POWERS];
  logic [POWERS-1:0] power_ready[POWER_SETS];
  logic set_busy[POWER_SETS];
  logic [STEP_W-1:0] power_step[POWER_SETS];
  logic key_set;
  logic run_set;

  // Accumulators
  poly_value_t lane_value[POLY_LANES];
  logic [POLY_LANES-1:0] lane_used;
  logic [POLY_LANES-1:0] lane_busy;
  logic [POLY_LANE_W-1:0] lane_ptr;
  logic folding;
  logic [POLY_LANE_W-1:0] fold_step;

  // Key intake
  logic s_ready;
  logic key_take;

  assign key_take = in_valid && (in_op.kind == POLY_OP_KEY) && !set_busy[key_set] && s_ready;

  // Power operations: r^2 = r * r, r^3 = r^2 * r, r^4 = r^2 * r^2, r^5 = r^4 * r
  logic power_pending[POWER_SETS];
  logic power_issue;
  logic power_issue_set;
  logic [2:0] operand_a_index[POWER_SETS];
  logic [2:0] operand_b_index[POWER_SETS];

  always_comb begin
    for (int set = 0; set < POWER_SETS; set++) begin
      operand_a_index[set] = 3'd0;
      operand_b_index[set] = 3'd0;
      unique case (power_step[set])
        3'd3: operand_a_index[set] = 3'd1;
        3'd4: begin
          operand_a_index[set] = 3'd1;
          operand_b_index[set] = 3'd1;
        end
        3'd5: operand_a_index[set] = 3'd3;
        default: ;
      endcase
      power_pending[set] = set_busy[set] && (power_step[set] != STEP_DONE) &&
          power_ready[set][operand_a_index[set]] && power_ready[set][operand_b_index[set]];
    end
    power_issue = power_pending[0] || power_pending[1];
    power_issue_set = !power_pending[0];
  end

  // Block and fold operations, in order, when no power operation takes the multiplier
  logic [POLY_LANE_W:0] fold_sum_index;
  logic [POLY_LANE_W-1:0] fold_lane;
  logic [2:0] fold_power;
  logic fold_issue;
  logic block_issue;
  logic block_waiting;

  always_comb begin
    fold_sum_index = {1'b0, lane_ptr} + {1'b0, fold_step};
    fold_lane = (fold_sum_index >= (POLY_LANE_W + 1)'(POLY_LANES)) ?
        POLY_LANE_W'(fold_sum_index - (POLY_LANE_W + 1)'(POLY_LANES)) :
        POLY_LANE_W'(fold_sum_index);
    fold_power = 3'(POWERS - 1) - 3'(fold_step);
    fold_issue = !power_issue && folding && !lane_busy[fold_lane] &&
        power_ready[run_set][fold_power];
    block_waiting = in_valid && (in_op.kind == POLY_OP_BLOCK) && !folding;
    block_issue = !power_issue && block_waiting && !lane_busy[lane_ptr] &&
        (!lane_used[lane_ptr] || power_ready[run_set][POWERS-1]);
  end

  assign in_ready = key_take || block_issue;

  // Multiplier operands
  logic mul_in_valid;
  poly_value_t mul_a;
  poly_value_t mul_b;
  poly_block_t mul_m;
  poly_tag_t mul_tag;

  always_comb begin
    mul_in_valid = power_issue || fold_issue || block_issue;
    mul_a = '0;
    mul_b = power[run_set][POWERS-1];
    mul_m = '0;
    mul_tag = '{dest: POLY_DEST_LANE, index: lane_ptr, set: run_set, last: 1'b0};
    if (power_issue) begin
      mul_a = power[power_issue_set][operand_a_index[power_issue_set]];
      mul_b = power[power_issue_set][operand_b_index[power_issue_set]];
      mul_tag.dest = POLY_DEST_POWER;
      mul_tag.index = POLY_LANE_W'(power_step[power_issue_set] - 1'b1);
      mul_tag.set = power_issue_set;
    end else if (folding) begin
      if (lane_used[fold_lane]) begin
        mul_a = lane_value[fold_lane];
      end
      mul_b = power[run_set][fold_power];
      mul_tag.dest = POLY_DEST_FOLD;
      mul_tag.index = fold_step;
      mul_tag.last = (fold_step == POLY_LANE_W'(POLY_LANES - 1));
    end else begin
      if (lane_used[lane_ptr]) begin
        mul_a = lane_value[lane_ptr];
      end
      mul_m = to_limbs({2'b01, in_op.value});
    end
  end

  logic mul_out_valid;
  poly_value_t mul_out_value;
  poly_tag_t mul_out_tag;

  arr_chacha_poly_mul mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .in_m     (mul_m),
      .in_tag   (mul_tag),
      .out_valid(mul_out_valid),
      .out_value(mul_out_value),
      .out_tag  (mul_out_tag)
  );

  logic write_lane;
  logic write_power;
  logic write_fold;

  assign write_lane  = mul_out_valid && (mul_out_tag.dest == POLY_DEST_LANE);
  assign write_power = mul_out_valid && (mul_out_tag.dest == POLY_DEST_POWER);
  assign write_fold  = mul_out_valid && (mul_out_tag.dest == POLY_DEST_FOLD);

  // Sequencing state
  logic last_fold;

  assign last_fold = fold_issue && (fold_step == POLY_LANE_W'(POLY_LANES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < POWER_SETS; set++) begin
        power_ready[set] <= '0;
        set_busy[set] <= 1'b0;
        power_step[set] <= STEP_DONE;
      end
      key_set   <= 1'b0;
      run_set   <= 1'b0;
      lane_used <= '0;
      lane_busy <= '0;
      lane_ptr  <= '0;
      folding   <= 1'b0;
      fold_step <= '0;
    end else begin
      if (key_take) begin
        power_ready[key_set] <= POWERS'(1);
        set_busy[key_set] <= 1'b1;
        power_step[key_set] <= 3'd2;
        key_set <= !key_set;
      end
      if (power_issue) begin
        power_step[power_issue_set] <= power_step[power_issue_set] + 1'b1;
      end
      if (write_power) begin
        power_ready[mul_out_tag.set][mul_out_tag.index] <= 1'b1;
      end

      if (write_lane) begin
        lane_busy[mul_out_tag.index] <= 1'b0;
      end
      if (block_issue) begin
        lane_busy[lane_ptr] <= 1'b1;
        lane_used[lane_ptr] <= 1'b1;
        lane_ptr <= (lane_ptr == POLY_LANE_W'(POLY_LANES - 1)) ? '0 : lane_ptr + 1'b1;
        if (in_op.last) begin
          folding   <= 1'b1;
          fold_step <= '0;
        end
      end
      if (fold_issue) begin
        fold_step <= fold_step + 1'b1;
      end
      if (last_fold) begin
        set_busy[run_set] <= 1'b0;
        run_set <= !run_set;
        lane_used <= '0;
        lane_ptr <= '0;
        folding <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (key_take) begin
      power[key_set][0] <= widen(to_limbs({2'b00, in_op.value}));
    end
    if (write_power) begin
      power[mul_out_tag.set][mul_out_tag.index] <= mul_out_value;
    end
    if (write_lane) begin
      lane_value[mul_out_tag.index] <= mul_out_value;
    end
  end

  // Fold sum
  poly_sum_t fold_sum;
  poly_sum_t fold_sum_next;
  logic final_valid;

  always_comb begin
    for (int limb = 0; limb < LIMBS; limb++) begin
      fold_sum_next[limb] = SUM_LIMB_W'(mul_out_value[limb]);
      if (mul_out_tag.index != '0) begin
        fold_sum_next[limb] = fold_sum_next[limb] + fold_sum[limb];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= write_fold && mul_out_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fold) begin
      fold_sum <= fold_sum_next;
    end
  end

  // s waits for its packet's fold. The FIFO has room for every set and one packet in the
  // final stage, and key intake checks its ready, so its count is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  logic [127:0] s_head;
  logic s_valid;

  arr_fifo #(
      .T    (logic [127:0]),
      .DEPTH(POLY_S_DEPTH)
  ) s_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (key_take),
      .in_ready (s_ready),
      .in_data  (in_op.s),
      .out_valid(s_valid),
      .out_ready(final_valid),
      .out_data (s_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arr_chacha_poly_final final_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (final_valid),
      .in_sum   (fold_sum),
      .in_s     (s_head),
      .out_valid(out_valid),
      .out_tag  (out_tag)
  );

endmodule
