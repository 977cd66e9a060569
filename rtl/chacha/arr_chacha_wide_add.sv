// Pipelined adder, one CHUNK-bit slice per stage with the carry passed on, result mod 2^WIDTH
module arr_chacha_wide_add #(
    parameter  int unsigned WIDTH  = 132,
    parameter  int unsigned CHUNK  = 33,
    localparam int unsigned STAGES = (WIDTH + CHUNK - 1) / CHUNK
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_a,
    input  logic [WIDTH-1:0] in_b,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_sum
);

  localparam int unsigned PADDED_W = STAGES * CHUNK;

  logic stage_valid[STAGES+1];
  logic [PADDED_W-1:0] stage_sum[STAGES+1];
  logic [PADDED_W-1:0] stage_addend[STAGES+1];
  logic stage_carry[STAGES+1];

  // The sum replaces the first operand one slice per stage
  assign stage_valid[0] = in_valid;
  assign stage_sum[0] = PADDED_W'(in_a);
  assign stage_addend[0] = PADDED_W'(in_b);
  assign stage_carry[0] = 1'b0;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : gen_stage
    localparam int unsigned LOW = (stage - 1) * CHUNK;
    logic [CHUNK:0] slice_sum;

    assign slice_sum = {1'b0, stage_sum[stage-1][LOW+:CHUNK]} +
        {1'b0, stage_addend[stage-1][LOW+:CHUNK]} + (CHUNK + 1)'(stage_carry[stage-1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[stage] <= 1'b0;
      end else begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        stage_sum[stage] <= stage_sum[stage-1];
        stage_sum[stage][LOW+:CHUNK] <= slice_sum[CHUNK-1:0];
        stage_carry[stage] <= slice_sum[CHUNK];
        stage_addend[stage] <= stage_addend[stage-1];
      end
    end
  end

  assign out_valid = stage_valid[STAGES];
  assign out_sum   = stage_sum[STAGES][WIDTH-1:0];

endmodule
