// SA key engine: device key, table key, key unwrap, sealing and derived keys
//
// One iterative AES core and one GF(2^128) multiplier run a fixed sequence per request.
// Loading the device key derives the AES-SIV table key and its CMAC constants. An open
// request checks and decrypts a sealed blob; a seal request unwraps an RFC 5649 blob
// under the device key and seals it. Both end by deriving H to H^4 and the AES
// decryption key from the recovered key material. The PKA's unwrap server borrows the
// AES core one block at a time, taking turns with this sequencer.
module arr_sa_keys
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic      [255:0] device_key,
    input  logic              zeroize,
    output logic              key_loaded,
    input  logic              request_valid,
    output logic              request_ready,
    input  logic              request_seal,
    input  logic      [ 15:0] request_index,
    input  key_size_e         request_key_size,
    input  logic      [383:0] request_blob,
    output logic              result_valid,
    output logic              result_ok,
    output logic      [383:0] result_blob,
    output sa_keys_t          result_keys,
    input  logic              unwrap_block_valid,
    output logic              unwrap_block_ready,
    input  logic      [127:0] unwrap_block,
    output logic              unwrap_block_done,
    output logic      [127:0] unwrap_block_out
);

  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_TABLE_1,
    STEP_TABLE_2,
    STEP_TABLE_3,
    STEP_TABLE_4,
    STEP_CMAC_L,
    STEP_CMAC_ZERO,
    STEP_UNWRAP,
    STEP_UNWRAP_CHECK,
    STEP_SIV_AD,
    STEP_SEAL_T1,
    STEP_SEAL_T2,
    STEP_SEAL_CTR0,
    STEP_SEAL_CTR1,
    STEP_OPEN_CTR0,
    STEP_OPEN_CTR1,
    STEP_OPEN_T1,
    STEP_OPEN_T2,
    STEP_HASH_KEY,
    STEP_POWER_2,
    STEP_POWER_3,
    STEP_POWER_4,
    STEP_FINISH
  } step_e;

  step_e step_q;
  logic issue_q;

  // Key store
  logic loaded_q;
  logic load_pending_q;
  logic [255:0] device_key_q;
  logic [255:0] device_decrypt_key_q;
  logic [255:0] s2v_key_q;
  logic [255:0] ctr_key_q;
  logic [127:0] cmac_k1_q;
  logic [127:0] cmac_k2_q;
  logic [127:0] s2v_zero_q;

  // Request context
  logic seal_q;
  logic [15:0] index_q;
  key_size_e key_size_q;
  logic [127:0] siv_q;
  logic [255:0] text_q;
  logic [63:0] unwrap_a_q;
  logic [4:0] unwrap_step_q;
  logic [127:0] s2v_d_q;
  logic [127:0] s2v_x_q;
  logic ok_q;
  logic [255:0] cipher_key_q;
  logic [255:0] decrypt_key_q;
  logic [127:0] hash_h1_q;
  logic [127:0] hash_h2_q;
  logic [127:0] hash_h3_q;
  logic [127:0] hash_h4_q;
  logic result_valid_q;

  // AES core and multiplier
  logic aes_start;
  logic aes_decrypt;
  key_size_e aes_key_size;
  logic [255:0] aes_key;
  logic [127:0] aes_block;
  logic aes_busy;
  logic aes_done;
  logic [127:0] aes_out;
  logic [255:0] aes_key_last;
  logic gf_start;
  logic [127:0] gf_a;
  logic gf_busy;
  logic gf_done;
  logic [127:0] gf_product;

  logic step_is_multiply;
  logic step_done;
  logic keys_aes_request;
  logic keys_aes_grant;
  logic keys_aes_done;
  logic unwrap_grant;
  logic unwrap_owner_q;
  logic unwrap_last_q;
  logic [1:0] unwrap_semiblock;
  logic [127:0] siv_counter;
  logic [255:0] key_mask;

  function automatic logic [127:0] dbl(logic [127:0] value);
    return {value[126:0], 1'b0} ^ (value[127] ? 128'h87 : 128'h0);
  endfunction

  assign step_is_multiply = (step_q == STEP_POWER_2) || (step_q == STEP_POWER_3) ||
                            (step_q == STEP_POWER_4);
  assign step_done = step_is_multiply ? gf_done : keys_aes_done;

  // Wrapped blob semiblock for this unwrap step (t counts 24 down to 1)
  assign unwrap_semiblock = unwrap_step_q[1:0] - 2'd1;
  assign siv_counter = siv_q & ~{64'h0, 32'h8000_0000, 32'h8000_0000};

  always_comb begin
    unique case (key_size_q)
      KEY_128: key_mask = {{128{1'b1}}, 128'h0};
      KEY_192: key_mask = {{192{1'b1}}, 64'h0};
      default: key_mask = '1;
    endcase
  end

  // Core sharing. A held issue waits while the unwrap server has a block in the core, and
  // when both ask, the one that did not go last wins, so neither side starves.
  assign keys_aes_request = issue_q && !step_is_multiply;
  assign unwrap_grant = unwrap_block_valid && !aes_busy && (!keys_aes_request || !unwrap_last_q);
  assign keys_aes_grant = keys_aes_request && !aes_busy && !unwrap_grant;
  assign keys_aes_done = aes_done && !unwrap_owner_q;
  assign unwrap_block_ready = unwrap_grant;
  assign unwrap_block_done = aes_done && unwrap_owner_q;
  assign unwrap_block_out = aes_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwrap_owner_q <= 1'b0;
      unwrap_last_q  <= 1'b0;
    end else if (unwrap_grant || keys_aes_grant) begin
      unwrap_owner_q <= unwrap_grant;
      unwrap_last_q  <= unwrap_grant;
    end
  end

  // Operands of each AES step
  always_comb begin
    aes_decrypt = 1'b0;
    aes_key_size = KEY_256;
    aes_key = s2v_key_q;
    aes_block = '0;
    unique case (step_q)
      STEP_TABLE_1: begin
        aes_key   = device_key_q;
        aes_block = 128'd1;
      end
      STEP_TABLE_2: begin
        aes_key   = device_key_q;
        aes_block = 128'd2;
      end
      STEP_TABLE_3: begin
        aes_key   = device_key_q;
        aes_block = 128'd3;
      end
      STEP_TABLE_4: begin
        aes_key   = device_key_q;
        aes_block = 128'd4;
      end
      STEP_CMAC_ZERO: aes_block = cmac_k1_q;
      STEP_UNWRAP: begin
        aes_key = device_decrypt_key_q;
        aes_decrypt = 1'b1;
        aes_block = {unwrap_a_q ^ {59'h0, unwrap_step_q}, text_q[255-64*unwrap_semiblock-:64]};
      end
      STEP_SIV_AD: aes_block = {index_q[7:0], index_q[15:8], 16'h0, 8'h80, 88'h0} ^ cmac_k2_q;
      STEP_SEAL_T1, STEP_OPEN_T1: aes_block = text_q[255:128];
      STEP_SEAL_T2, STEP_OPEN_T2: aes_block = s2v_x_q ^ text_q[127:0] ^ s2v_d_q ^ cmac_k1_q;
      STEP_SEAL_CTR0, STEP_OPEN_CTR0: begin
        aes_key   = ctr_key_q;
        aes_block = siv_counter;
      end
      STEP_SEAL_CTR1, STEP_OPEN_CTR1: begin
        aes_key   = ctr_key_q;
        aes_block = {siv_counter[127:32], siv_counter[31:0] + 32'd1};
      end
      STEP_HASH_KEY: begin
        aes_key = cipher_key_q;
        aes_key_size = key_size_q;
      end
      default: ;
    endcase
    if (unwrap_grant) begin
      aes_decrypt = 1'b1;
      aes_key_size = KEY_256;
      aes_key = device_decrypt_key_q;
      aes_block = unwrap_block;
    end
  end

  assign aes_start = keys_aes_grant || unwrap_grant;
  assign gf_start = issue_q && step_is_multiply;
  assign gf_a = (step_q == STEP_POWER_2) ? hash_h1_q : (step_q == STEP_POWER_3) ? hash_h2_q
                                                                                 : hash_h3_q;

  arr_aes_iter aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (aes_start),
      .decrypt  (aes_decrypt),
      .key_size (aes_key_size),
      .key      (aes_key),
      .block_in (aes_block),
      .busy     (aes_busy),
      .done     (aes_done),
      .block_out(aes_out),
      .key_last (aes_key_last)
  );

  arr_sa_gf_mul multiplier (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (gf_start),
      .operand_a(gf_a),
      .operand_b(hash_h1_q),
      .busy     (gf_busy),
      .done     (gf_done),
      .product  (gf_product)
  );

  // A zeroize can leave the core finishing an abandoned block, so wait for it. A block of
  // the unwrap server does not hold up a request.
  assign request_ready = (step_q == STEP_IDLE) && !load_pending_q && !load && !zeroize &&
                         !result_valid_q && !(aes_busy && !unwrap_owner_q) && !gf_busy;

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      issue_q <= 1'b0;
      loaded_q <= 1'b0;
      load_pending_q <= 1'b0;
      result_valid_q <= 1'b0;
      ok_q <= 1'b0;
      unwrap_step_q <= '0;
    end else begin
      issue_q <= keys_aes_request && !keys_aes_grant;
      result_valid_q <= 1'b0;
      if (load) begin
        load_pending_q <= 1'b1;
        loaded_q <= 1'b0;
      end

      unique case (step_q)
        STEP_IDLE: begin
          if (load_pending_q && !load && !(aes_busy && !unwrap_owner_q)) begin
            load_pending_q <= 1'b0;
            step_q <= STEP_TABLE_1;
            issue_q <= 1'b1;
          end else if (request_valid && request_ready) begin
            ok_q <= loaded_q;
            if (!loaded_q) begin
              step_q <= STEP_FINISH;
            end else if (request_seal) begin
              step_q <= STEP_UNWRAP;
              unwrap_step_q <= 5'd24;
              issue_q <= 1'b1;
            end else begin
              step_q  <= STEP_SIV_AD;
              issue_q <= 1'b1;
            end
          end
        end
        STEP_UNWRAP_CHECK: begin
          ok_q <= (unwrap_a_q == KWP_CHECK);
          step_q <= (unwrap_a_q == KWP_CHECK) ? STEP_SIV_AD : STEP_FINISH;
          issue_q <= (unwrap_a_q == KWP_CHECK);
        end
        STEP_FINISH: begin
          result_valid_q <= 1'b1;
          step_q <= STEP_IDLE;
        end
        default: begin
          if (step_done && !issue_q) begin
            issue_q <= 1'b1;
            unique case (step_q)
              STEP_TABLE_1: step_q <= STEP_TABLE_2;
              STEP_TABLE_2: step_q <= STEP_TABLE_3;
              STEP_TABLE_3: step_q <= STEP_TABLE_4;
              STEP_TABLE_4: step_q <= STEP_CMAC_L;
              STEP_CMAC_L: step_q <= STEP_CMAC_ZERO;
              STEP_CMAC_ZERO: begin
                step_q   <= STEP_IDLE;
                issue_q  <= 1'b0;
                loaded_q <= !load_pending_q;
              end
              STEP_UNWRAP: begin
                unwrap_step_q <= unwrap_step_q - 5'd1;
                if (unwrap_step_q == 5'd1) begin
                  step_q  <= STEP_UNWRAP_CHECK;
                  issue_q <= 1'b0;
                end
              end
              STEP_SIV_AD: step_q <= seal_q ? STEP_SEAL_T1 : STEP_OPEN_CTR0;
              STEP_SEAL_T1: step_q <= STEP_SEAL_T2;
              STEP_SEAL_T2: step_q <= STEP_SEAL_CTR0;
              STEP_SEAL_CTR0: step_q <= STEP_SEAL_CTR1;
              STEP_SEAL_CTR1: step_q <= STEP_HASH_KEY;
              STEP_OPEN_CTR0: step_q <= STEP_OPEN_CTR1;
              STEP_OPEN_CTR1: step_q <= STEP_OPEN_T1;
              STEP_OPEN_T1: step_q <= STEP_OPEN_T2;
              STEP_OPEN_T2: begin
                if (aes_out == siv_q) begin
                  step_q <= STEP_HASH_KEY;
                end else begin
                  step_q <= STEP_FINISH;
                  issue_q <= 1'b0;
                  ok_q <= 1'b0;
                end
              end
              STEP_HASH_KEY: step_q <= STEP_POWER_2;
              STEP_POWER_2: step_q <= STEP_POWER_3;
              STEP_POWER_3: step_q <= STEP_POWER_4;
              default: begin
                step_q  <= STEP_FINISH;
                issue_q <= 1'b0;
              end
            endcase
          end
        end
      endcase

      // Zeroize abandons any sequence; the result, if one was due, reports failure
      if (zeroize) begin
        loaded_q <= 1'b0;
        load_pending_q <= 1'b0;
        issue_q <= 1'b0;
        if (step_q != STEP_IDLE && step_q != STEP_TABLE_1 && step_q != STEP_TABLE_2 &&
            step_q != STEP_TABLE_3 && step_q != STEP_TABLE_4 && step_q != STEP_CMAC_L &&
            step_q != STEP_CMAC_ZERO) begin
          step_q <= STEP_FINISH;
          ok_q   <= 1'b0;
        end else begin
          step_q <= STEP_IDLE;
        end
      end
    end
  end

  // Key registers and step results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_key_q <= '0;
      device_decrypt_key_q <= '0;
      s2v_key_q <= '0;
      ctr_key_q <= '0;
      cmac_k1_q <= '0;
      cmac_k2_q <= '0;
      s2v_zero_q <= '0;
    end else if (zeroize) begin
      device_key_q <= '0;
      device_decrypt_key_q <= '0;
      s2v_key_q <= '0;
      ctr_key_q <= '0;
      cmac_k1_q <= '0;
      cmac_k2_q <= '0;
      s2v_zero_q <= '0;
    end else begin
      if (load) begin
        device_key_q <= device_key;
      end
      if (keys_aes_done) begin
        unique case (step_q)
          STEP_TABLE_1: begin
            s2v_key_q[255:128]   <= aes_out;
            device_decrypt_key_q <= aes_key_last;
          end
          STEP_TABLE_2: s2v_key_q[127:0] <= aes_out;
          STEP_TABLE_3: ctr_key_q[255:128] <= aes_out;
          STEP_TABLE_4: ctr_key_q[127:0] <= aes_out;
          STEP_CMAC_L: begin
            cmac_k1_q <= dbl(aes_out);
            cmac_k2_q <= dbl(dbl(aes_out));
          end
          STEP_CMAC_ZERO: s2v_zero_q <= dbl(aes_out);
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid && request_ready) begin
      seal_q <= request_seal;
      index_q <= request_index;
      key_size_q <= request_key_size;
      siv_q <= request_blob[383:256];
      text_q <= request_blob[255:0];
      unwrap_a_q <= request_blob[383:320];
      if (request_seal) begin
        text_q <= request_blob[319:64];
      end
    end
    if (keys_aes_done) begin
      unique case (step_q)
        STEP_UNWRAP: begin
          unwrap_a_q <= aes_out[127:64];
          text_q[255-64*unwrap_semiblock-:64] <= aes_out[63:0];
        end
        STEP_SIV_AD: s2v_d_q <= s2v_zero_q ^ aes_out;
        STEP_SEAL_T1, STEP_OPEN_T1: s2v_x_q <= aes_out;
        STEP_SEAL_T2: siv_q <= aes_out;
        STEP_SEAL_CTR0: begin
          text_q[255:128] <= text_q[255:128] ^ aes_out;
          cipher_key_q[255:128] <= text_q[255:128];
        end
        STEP_SEAL_CTR1: begin
          text_q[127:0] <= text_q[127:0] ^ aes_out;
          cipher_key_q[127:0] <= text_q[127:0];
        end
        STEP_OPEN_CTR0: text_q[255:128] <= text_q[255:128] ^ aes_out;
        STEP_OPEN_CTR1: text_q[127:0] <= text_q[127:0] ^ aes_out;
        STEP_OPEN_T2: cipher_key_q <= text_q;
        STEP_HASH_KEY: begin
          hash_h1_q <= aes_out;
          decrypt_key_q <= aes_key_last;
        end
        default: ;
      endcase
    end
    if (gf_done) begin
      unique case (step_q)
        STEP_POWER_2: hash_h2_q <= gf_product;
        STEP_POWER_3: hash_h3_q <= gf_product;
        default: hash_h4_q <= gf_product;
      endcase
    end
  end

  assign key_loaded = loaded_q;
  assign result_valid = result_valid_q;
  assign result_ok = ok_q;
  assign result_blob = seal_q ? {siv_q, text_q} : '0;
  assign result_keys = '{
          cipher_key: cipher_key_q & key_mask,
          decrypt_key: decrypt_key_q,
          hash_h1: hash_h1_q,
          hash_h2: hash_h2_q,
          hash_h3: hash_h3_q,
          hash_h4: hash_h4_q
      };

endmodule
