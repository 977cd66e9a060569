// HMAC state requester chunk counts and key clearing
module arr_sa_hmac_checker
  import arr_hash_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      hmac_engine_result_valid,
    input logic                      sa_hash_chunk_valid,
    input logic                      hash_sa_chunk_ready,
    input hash_chunk_t               sa_hash_chunk,
    input logic                      sa_hash_open_valid,
    input logic                      hash_sa_open_ready,
    input hash_alg_e                 alg_q,
    input logic        [STATE_W-1:0] key_q
);

  logic chunk_fire;
  logic open_fire;
  logic [3:0] chunks_sent;

  assign chunk_fire = sa_hash_chunk_valid && hash_sa_chunk_ready;
  assign open_fire  = sa_hash_open_valid && hash_sa_open_ready;

  logic unused_chunk;
  assign unused_chunk = ^{sa_hash_chunk.context_id, sa_hash_chunk.kind, sa_hash_chunk.bytes,
                          sa_hash_chunk.icv_half, sa_hash_chunk.data};

  assert_no_open_while_sending :
  assert property (@(posedge clk) disable iff (!rst_n) !(sa_hash_open_valid && sa_hash_chunk_valid));

  // Exactly one block per context, closed by its last chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunks_sent <= '0;
    end else if (open_fire) begin
      chunks_sent <= '0;
    end else if (chunk_fire) begin
      chunks_sent <= chunks_sent + 4'd1;
    end
  end

  assert_block_chunks :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> (sa_hash_chunk.last == (chunks_sent == (wide(
      alg_q
  ) ? 4'd7 : 4'd3))));

  // The key is gone once its states are out
  assert_key_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) hmac_engine_result_valid |-> key_q == '0);

endmodule

bind arr_sa_hmac arr_sa_hmac_checker checker_inst (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hmac_engine_result_valid(hmac_engine_result_valid),
    .sa_hash_chunk_valid     (sa_hash_chunk_valid),
    .hash_sa_chunk_ready     (hash_sa_chunk_ready),
    .sa_hash_chunk           (sa_hash_chunk),
    .sa_hash_open_valid      (sa_hash_open_valid),
    .hash_sa_open_ready      (hash_sa_open_ready),
    .alg_q                   (alg_q),
    .key_q                   (key_q)
);

bind arr_sa_hmac arr_handshake_checker #(
    .WIDTH(2 * STATE_W)
) result_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (hmac_engine_result_valid),
    .ready  (engine_hmac_result_ready),
    .payload({hmac_engine_result_inner, hmac_engine_result_outer})
);
