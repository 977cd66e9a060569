// HMAC inner and outer states for sa_add. We open two state contexts on the hash cluster's SA
// port, send the key block XOR ipad into the first and XOR opad into the second, and return
// both chaining values once the cluster has answered for both. The key is cleared as soon as
// its last chunk has gone, so only the states leave this module.
module arr_sa_hmac
  import arr_pkg::*;
  import arr_hash_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // SA engine
    input  logic                         engine_hmac_request_valid,
    output logic                         hmac_engine_request_ready,
    input  auth_e                        engine_hmac_request_auth,
    input  logic         [  STATE_W-1:0] engine_hmac_request_key,
    output logic                         hmac_engine_result_valid,
    input  logic                         engine_hmac_result_ready,
    output logic         [  STATE_W-1:0] hmac_engine_result_inner,
    output logic         [  STATE_W-1:0] hmac_engine_result_outer,
    // Hash cluster
    output logic                         sa_hash_open_valid,
    input  logic                         hash_sa_open_ready,
    input  logic         [CONTEXT_W-1:0] hash_sa_open_context,
    output hash_alg_e                    sa_hash_open_alg,
    output logic                         sa_hash_chunk_valid,
    input  logic                         hash_sa_chunk_ready,
    output hash_chunk_t                  sa_hash_chunk,
    input  logic                         hash_sa_result_valid,
    output logic                         sa_hash_result_ready,
    input  hash_result_t                 hash_sa_result
);

  localparam logic [7:0] IPAD = 8'h36;
  localparam logic [7:0] OPAD = 8'h5c;

  typedef enum logic [2:0] {
    STEP_IDLE       = 3'd0,
    STEP_OPEN_INNER = 3'd1,
    STEP_SEND_INNER = 3'd2,
    STEP_OPEN_OUTER = 3'd3,
    STEP_SEND_OUTER = 3'd4,
    STEP_COLLECT    = 3'd5,
    STEP_DONE       = 3'd6
  } step_e;

  step_e step_q;
  logic active_q;
  hash_alg_e alg_q;
  logic [STATE_W-1:0] key_q;
  logic [2:0] chunk_index_q;
  logic [CONTEXT_W-1:0] inner_context_q;
  logic [CONTEXT_W-1:0] outer_context_q;
  logic inner_done_q;
  logic outer_done_q;

  logic request_fire;
  logic open_fire;
  logic chunk_fire;
  logic result_fire;
  logic chunk_last;
  logic sending_outer;
  logic result_inner;

  assign request_fire = engine_hmac_request_valid && hmac_engine_request_ready;
  assign open_fire = sa_hash_open_valid && hash_sa_open_ready;
  assign chunk_fire = sa_hash_chunk_valid && hash_sa_chunk_ready;
  assign result_fire = hash_sa_result_valid && sa_hash_result_ready;
  assign chunk_last = chunk_index_q == (wide(alg_q) ? 3'd7 : 3'd3);
  assign sending_outer = (step_q == STEP_SEND_OUTER);

  // Once the inner context has retired, the outer one may get the same id
  assign result_inner = !inner_done_q && (hash_sa_result.context_id == inner_context_q);

  // Ports
  assign hmac_engine_request_ready = active_q && (step_q == STEP_IDLE);
  assign hmac_engine_result_valid = (step_q == STEP_DONE);
  assign sa_hash_open_valid = (step_q == STEP_OPEN_INNER) || (step_q == STEP_OPEN_OUTER);
  assign sa_hash_open_alg = alg_q;
  assign sa_hash_chunk_valid = (step_q == STEP_SEND_INNER) || sending_outer;
  // The inner result can come before the outer context opens. We take it at once, because it
  // would otherwise hold the packets' results behind it while every other context waits for
  // one of them, and the outer open would never find a free context.
  assign sa_hash_result_ready = (step_q != STEP_IDLE) && (step_q != STEP_OPEN_INNER) &&
                                (step_q != STEP_DONE);

  // Key block chunks. The key is left-aligned, so the block is the key followed by zeros.
  always_comb begin
    logic [2*STATE_W-1:0] block;
    block = {key_q, {STATE_W{1'b0}}};
    sa_hash_chunk.context_id = sending_outer ? outer_context_q : inner_context_q;
    sa_hash_chunk.kind = CHUNK_DATA;
    sa_hash_chunk.last = chunk_last;
    sa_hash_chunk.bytes = 5'd16;
    sa_hash_chunk.icv_half = 1'b0;
    sa_hash_chunk.data = block[2*STATE_W-1-128*chunk_index_q-:128] ^
        {16{sending_outer ? OPAD : IPAD}};
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      active_q <= 1'b0;
      chunk_index_q <= '0;
      inner_done_q <= 1'b0;
      outer_done_q <= 1'b0;
      key_q <= '0;
    end else begin
      active_q <= 1'b1;
      unique case (step_q)
        STEP_IDLE: begin
          if (request_fire) begin
            step_q <= STEP_OPEN_INNER;
            key_q  <= engine_hmac_request_key;
          end
        end
        STEP_OPEN_INNER: begin
          if (open_fire) begin
            step_q <= STEP_SEND_INNER;
          end
        end
        STEP_SEND_INNER, STEP_SEND_OUTER: begin
          if (chunk_fire) begin
            chunk_index_q <= chunk_index_q + 3'd1;
            if (chunk_last) begin
              chunk_index_q <= '0;
              step_q <= sending_outer ? STEP_COLLECT : STEP_OPEN_OUTER;
              if (sending_outer) begin
                key_q <= '0;
              end
            end
          end
        end
        STEP_OPEN_OUTER: begin
          if (open_fire) begin
            step_q <= STEP_SEND_OUTER;
          end
        end
        STEP_COLLECT: begin
          if (inner_done_q && outer_done_q) begin
            step_q <= STEP_DONE;
          end
        end
        STEP_DONE: begin
          if (engine_hmac_result_ready) begin
            step_q <= STEP_IDLE;
            inner_done_q <= 1'b0;
            outer_done_q <= 1'b0;
          end
        end
        default: step_q <= STEP_IDLE;
      endcase

      if (result_fire && result_inner) begin
        inner_done_q <= 1'b1;
      end
      if (result_fire && !result_inner) begin
        outer_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      alg_q <= alg_of_auth(engine_hmac_request_auth);
    end
    if (open_fire && (step_q == STEP_OPEN_INNER)) begin
      inner_context_q <= hash_sa_open_context;
    end
    if (open_fire && (step_q == STEP_OPEN_OUTER)) begin
      outer_context_q <= hash_sa_open_context;
    end
    if (result_fire && result_inner) begin
      hmac_engine_result_inner <= hash_sa_result.digest;
    end
    if (result_fire && !result_inner) begin
      hmac_engine_result_outer <= hash_sa_result.digest;
    end
  end

  logic unused_result;
  assign unused_result = hash_sa_result.icv_match;

endmodule
