// GHASH of one packet at a time with four interleaved accumulators, and the tag.
// Block i of a packet goes to accumulator i mod 4, which computes (acc ^ X) * H^4 on the shared
// three-stage multiplier. We keep the last multiplier input of each accumulator, so when the
// length block arrives the tag is (acc ^ X) * H + last[-1] * H^2 + last[-2] * H^3 + acc[+1]
// plus the tag mask, summed on a separate fold multiplier while the next packet streams in.
module arr_aes_ghash
  import arr_pkg::*;
  import arr_aes_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic                             in_start,
    input  logic                             in_hash,
    input  logic                             in_length,
    input  logic                             in_mask_load,
    input  logic         [            127:0] in_block,
    input  hash_powers_t                     in_powers,
    input  logic         [            127:0] in_icv,
    input  logic                             in_inbound,
    input  logic         [LANE_PACKET_W-1:0] in_packet,
    output logic                             out_valid,
    output logic         [            127:0] out_tag,
    output logic         [            127:0] out_icv,
    output logic                             out_inbound,
    output logic         [LANE_PACKET_W-1:0] out_packet
);

  localparam int unsigned ACCUMULATORS = 4;

  // Packet position and H powers. A start block uses its own powers before they are registered.
  logic [2:0] block_count;
  logic [1:0] accumulator_index;
  hash_powers_t powers;
  logic [127:0] tag_mask;

  logic [2:0] block_count_now;
  logic [1:0] accumulator_now;
  hash_powers_t powers_now;

  assign block_count_now = in_start ? 3'd0 : block_count;
  assign accumulator_now = in_start ? 2'd0 : accumulator_index;
  assign powers_now = in_start ? in_powers : powers;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
      accumulator_index <= '0;
    end else if (in_valid && (in_start || in_hash)) begin
      if (in_hash) begin
        block_count <= (block_count_now == 3'd4) ? 3'd4 : block_count_now + 3'd1;
        accumulator_index <= accumulator_now + 2'd1;
      end else begin
        block_count <= '0;
        accumulator_index <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_start) begin
      powers <= in_powers;
    end
    if (in_valid && in_mask_load) begin
      tag_mask <= reflect(in_block);
    end
  end

  // The first block of each accumulator in a packet starts from zero
  logic [127:0] accumulator[ACCUMULATORS];
  logic [127:0] last_input[ACCUMULATORS];
  logic [127:0] block_poly;
  logic [127:0] sum_now;

  // A start block never reads an accumulator, so the read muxes are steered by the registered
  // index and in_start only gates their output. This keeps in_start off the 128-bit mux selects.
  logic accumulator_live;
  logic [127:0] accumulator_held;

  assign block_poly = reflect(in_block);
  assign accumulator_live = !in_start && (block_count == 3'd4);
  assign accumulator_held = accumulator[accumulator_index];
  assign sum_now = (accumulator_live ? accumulator_held : 128'h0) ^ block_poly;

  always_ff @(posedge clk) begin
    if (in_valid && in_hash) begin
      last_input[accumulator_now] <= sum_now;
    end
  end

  // Main multiplier
  logic multiply_valid;
  logic [127:0] multiply_a[1];
  logic [127:0] multiply_b[1];
  logic product_valid;
  logic [127:0] product;
  logic [1:0] index_s1;
  logic [1:0] index_s2;

  assign multiply_valid = in_valid && in_hash;
  assign multiply_a[0]  = sum_now;
  assign multiply_b[0]  = reflect(powers_now.h4);

  arr_aes_ghash_mul #(
      .TERMS(1)
  ) main_multiplier (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (multiply_valid),
      .in_a       (multiply_a),
      .in_b       (multiply_b),
      .out_valid  (product_valid),
      .out_product(product)
  );

  logic multiply_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_valid_s1 <= 1'b0;
    end else begin
      multiply_valid_s1 <= multiply_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply_valid) begin
      index_s1 <= accumulator_now;
    end
    if (multiply_valid_s1) begin
      index_s2 <= index_s1;
    end
    if (product_valid) begin
      accumulator[index_s2] <= product;
    end
  end

  // Fold at the length block. Accumulator +1 holds block n-3 times H^4, written at the latest
  // in this cycle because that block entered at least three cycles ago.
  logic fold_valid;
  logic [127:0] fold_a[3];
  logic [127:0] fold_b[3];
  logic [127:0] fold_extra;
  logic fold_out_valid;
  logic [127:0] fold_sum;

  assign fold_valid = in_valid && in_hash && in_length;
  assign fold_a[0] = sum_now;
  assign fold_a[1] = (block_count_now >= 3'd1) ? last_input[accumulator_index-2'd1] : 128'h0;
  assign fold_a[2] = (block_count_now >= 3'd2) ? last_input[accumulator_index-2'd2] : 128'h0;
  assign fold_b[0] = reflect(powers_now.h1);
  assign fold_b[1] = reflect(powers_now.h2);
  assign fold_b[2] = reflect(powers_now.h3);
  assign fold_extra = tag_mask ^
      ((block_count_now >= 3'd3) ? accumulator[accumulator_index+2'd1] : 128'h0);

  arr_aes_ghash_mul #(
      .TERMS(3)
  ) fold_multiplier (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fold_valid),
      .in_a       (fold_a),
      .in_b       (fold_b),
      .out_valid  (fold_out_valid),
      .out_product(fold_sum)
  );

  // Tag fields wait beside the fold multiplier
  logic fold_valid_s1;
  logic [127:0] extra_s1;
  logic [127:0] extra_s2;
  logic [127:0] icv_s1;
  logic [127:0] icv_s2;
  logic inbound_s1;
  logic inbound_s2;
  logic [LANE_PACKET_W-1:0] packet_s1;
  logic [LANE_PACKET_W-1:0] packet_s2;

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      extra_s1   <= fold_extra;
      icv_s1     <= in_icv;
      inbound_s1 <= in_inbound;
      packet_s1  <= in_packet;
    end
    if (fold_valid_s1) begin
      extra_s2   <= extra_s1;
      icv_s2     <= icv_s1;
      inbound_s2 <= inbound_s1;
      packet_s2  <= packet_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_s1 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      fold_valid_s1 <= fold_valid;
      out_valid <= fold_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_out_valid) begin
      out_tag     <= reflect(fold_sum ^ extra_s2);
      out_icv     <= icv_s2;
      out_inbound <= inbound_s2;
      out_packet  <= packet_s2;
    end
  end

endmodule
