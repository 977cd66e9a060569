// GF(2^128) multiplier in GCM bit order, eight bits of the second operand per cycle
module arr_sa_gf_mul (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start,
    input  logic [127:0] operand_a,
    input  logic [127:0] operand_b,
    output logic         busy,
    output logic         done,
    output logic [127:0] product
);

  localparam logic [127:0] REDUCE = {8'he1, 120'h0};

  logic [127:0] multiplicand_q;
  logic [127:0] multiplier_q;
  logic [127:0] product_q;
  logic [3:0] step_q;
  logic busy_q;
  logic done_q;
  logic [127:0] multiplicand_next;
  logic [127:0] product_next;

  // Eight shift-and-add steps
  always_comb begin
    multiplicand_next = multiplicand_q;
    product_next = product_q;
    for (int i = 0; i < 8; i++) begin
      if (multiplier_q[127-i]) begin
        product_next = product_next ^ multiplicand_next;
      end
      multiplicand_next = multiplicand_next[0] ? ((multiplicand_next >> 1) ^ REDUCE)
                                               : (multiplicand_next >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else begin
      done_q <= busy_q && (step_q == 4'd15);
      if (start && !busy_q) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 4'd1;
        if (step_q == 4'd15) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && !busy_q) begin
      multiplicand_q <= operand_a;
      multiplier_q <= operand_b;
      product_q <= '0;
    end else if (busy_q) begin
      multiplicand_q <= multiplicand_next;
      multiplier_q <= multiplier_q << 8;
      product_q <= product_next;
    end
  end

  assign busy = busy_q;
  assign done = done_q;
  assign product = product_q;

endmodule
