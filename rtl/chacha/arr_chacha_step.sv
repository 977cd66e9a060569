// One ChaCha20 ring stage: a quarter of a quarter-round on all four columns, then the
// row rotation that moves between column and diagonal rounds
module arr_chacha_step #(
    parameter int unsigned STAGE = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  arr_chacha_pkg::chacha_slot_t in_slot,
    output logic                         out_valid,
    output arr_chacha_pkg::chacha_slot_t out_slot
);

  import arr_chacha_pkg::*;

  // Step position
  // The ring runs 80 steps of four per round, so step 10 * pass + STAGE has type
  // (STAGE + 2 * pass) mod 4, and the type never changes parity from pass to pass.
  logic [1:0] step_type;
  logic round_odd;
  logic [2:0] step_low;

  assign step_low  = 3'(10 * in_slot.pass + STAGE);
  assign step_type = step_low[1:0];
  assign round_odd = step_low[2];

  logic [3:0][31:0] row_a;
  logic [3:0][31:0] row_b;
  logic [3:0][31:0] row_c;
  logic [3:0][31:0] row_d;
  logic [3:0][31:0] sum;
  logic [3:0][31:0] mixed;
  logic [3:0][31:0] rotated;
  logic [3:0][31:0] next_b;
  logic [3:0][31:0] next_c;
  logic [3:0][31:0] next_d;
  chacha_slot_t slot_next;

  assign row_a = in_slot.state[3:0];
  assign row_b = in_slot.state[7:4];
  assign row_c = in_slot.state[11:8];
  assign row_d = in_slot.state[15:12];

  always_comb begin
    slot_next = in_slot;
    next_b = row_b;
    next_c = row_c;
    next_d = row_d;

    // Add, xor, rotate
    for (int column = 0; column < 4; column++) begin
      if (STAGE % 2 == 0) begin
        sum[column] = row_a[column] + row_b[column];
        mixed[column] = row_d[column] ^ sum[column];
        rotated[column] = step_type[1] ? {mixed[column][23:0], mixed[column][31:24]} :
            {mixed[column][15:0], mixed[column][31:16]};
      end else begin
        sum[column] = row_c[column] + row_d[column];
        mixed[column] = row_b[column] ^ sum[column];
        rotated[column] = step_type[1] ? {mixed[column][24:0], mixed[column][31:25]} :
            {mixed[column][19:0], mixed[column][31:20]};
      end
    end

    if (STAGE % 2 == 0) begin
      slot_next.state[3:0]   = sum;
      slot_next.state[15:12] = rotated;
    end else begin
      next_b = rotated;

      // Round end: diagonalize after a column round, undo it after a diagonal round
      if (step_type == 2'd3) begin
        if (!round_odd) begin
          next_b = {rotated[0], rotated[3:1]};
          next_c = {sum[1:0], sum[3:2]};
          next_d = {row_d[2:0], row_d[3]};
        end else begin
          next_b = {rotated[2:0], rotated[3]};
          next_c = {sum[1:0], sum[3:2]};
          next_d = {row_d[0], row_d[3:1]};
        end
      end else begin
        next_c = sum;
      end
      slot_next.state[7:4]   = next_b;
      slot_next.state[11:8]  = next_c;
      slot_next.state[15:12] = next_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_slot <= slot_next;
    end
  end

endmodule
