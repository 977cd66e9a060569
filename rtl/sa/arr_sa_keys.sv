// SA key engine: device key, table key, key unwrap, sealing and derived keys
//
// One iterative AES core and one GF(2^128) multiplier run a fixed sequence per request.
// Loading the device key derives the AES-SIV table key and its CMAC constants. An open
// request checks and decrypts a sealed blob; a seal request unwraps an RFC 5649 blob
// under the device key, has the HMAC states of an HMAC SA computed from its key, and
// seals the AES field and the states. Both end by deriving the AES decryption key, and
// for AES-GCM H to H^4. The PKA's unwrap server borrows the AES core one block at a time,
// taking turns with this sequencer.
module arr_sa_keys
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         load,
    input  logic      [           255:0] device_key,
    input  logic                         zeroize,
    output logic                         key_loaded,
    input  logic                         request_valid,
    output logic                         request_ready,
    input  logic                         request_seal,
    input  logic      [            15:0] request_index,
    input  key_size_e                    request_key_size,
    input  auth_e                        request_auth,
    input  logic      [  KEY_BLOB_W-1:0] request_blob,
    output logic                         result_valid,
    output logic                         result_ok,
    output logic      [  KEY_BLOB_W-1:0] result_blob,
    output sa_keys_t                     result_keys,
    output sa_auth_t                     result_auth,
    output logic                         hmac_request_valid,
    input  logic                         hmac_request_ready,
    output auth_e                        hmac_request_auth,
    output logic      [AUTH_STATE_W-1:0] hmac_request_key,
    input  logic                         hmac_result_valid,
    input  logic      [AUTH_STATE_W-1:0] hmac_result_inner,
    input  logic      [AUTH_STATE_W-1:0] hmac_result_outer,
    input  logic                         unwrap_block_valid,
    output logic                         unwrap_block_ready,
    input  logic      [           127:0] unwrap_block,
    output logic                         unwrap_block_done,
    output logic      [           127:0] unwrap_block_out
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
    STEP_HMAC_REQUEST,
    STEP_HMAC_WAIT,
    STEP_SIV_AD,
    STEP_SEAL_MAC,
    STEP_SEAL_CTR,
    STEP_OPEN_CTR,
    STEP_OPEN_MAC,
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

  // Request context. The key material is held in AES byte order, byte 0 in the top bits.
  logic seal_q;
  logic [15:0] index_q;
  key_size_e key_size_q;
  auth_e auth_q;
  logic [3:0] blocks_q;
  logic [3:0] semiblocks_q;
  logic [127:0] siv_q;
  logic [KEY_TEXT_W-1:0] text_q;
  logic [63:0] unwrap_a_q;
  logic [6:0] unwrap_step_q;
  logic [3:0] semiblock_q;
  logic [3:0] block_q;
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
  logic [63:0] text_semiblock;
  logic [127:0] text_block;
  logic last_block;
  logic unwrap_good;
  logic wide_auth;
  logic [127:0] siv_counter;
  logic [255:0] key_mask;
  logic [AUTH_STATE_W-1:0] hmac_key_mask;
  logic [KEY_BLOB_W-1:0] blob_mask;

  function automatic logic [127:0] dbl(logic [127:0] value);
    return {value[126:0], 1'b0} ^ (value[127] ? 128'h87 : 128'h0);
  endfunction

  assign step_is_multiply = (step_q == STEP_POWER_2) || (step_q == STEP_POWER_3) ||
                            (step_q == STEP_POWER_4);
  assign step_done = step_is_multiply ? gf_done : keys_aes_done;

  // Material under the step counters
  assign text_semiblock = text_q[KEY_TEXT_W-1-64*semiblock_q-:64];
  assign text_block = text_q[KEY_TEXT_W-1-128*block_q-:128];
  assign last_block = (block_q == blocks_q - 4'd1);
  assign siv_counter = siv_q & ~{64'h0, 32'h8000_0000, 32'h8000_0000};
  assign wide_auth = (auth_q == AUTH_SHA384_192) || (auth_q == AUTH_SHA512_256);

  // RFC 5649 check: the length in the integrity value, and zero padding behind the
  // 52 bytes of an HMAC-SHA1-96 SA
  assign unwrap_good = (unwrap_a_q == {KWP_ICV, 25'h0, staged_bytes(
      auth_q
  )}) && ((auth_q != AUTH_SHA1_96) || (text_q[KEY_TEXT_W-1-8*52-:32] == '0));

  always_comb begin
    unique case (key_size_q)
      KEY_128: key_mask = {{128{1'b1}}, 128'h0};
      KEY_192: key_mask = {{192{1'b1}}, 64'h0};
      default: key_mask = '1;
    endcase
    unique case (auth_q)
      AUTH_SHA1_96:    hmac_key_mask = {{160{1'b1}}, 352'h0};
      AUTH_SHA256_128: hmac_key_mask = {{256{1'b1}}, 256'h0};
      AUTH_SHA384_192: hmac_key_mask = {{384{1'b1}}, 128'h0};
      default:         hmac_key_mask = '1;
    endcase
    unique case (blocks_q)
      4'd6:    blob_mask = {{896{1'b1}}, 512'h0};
      4'd10:   blob_mask = '1;
      default: blob_mask = {{384{1'b1}}, 1024'h0};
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
        aes_block = {unwrap_a_q ^ {57'h0, unwrap_step_q}, text_semiblock};
      end
      STEP_SIV_AD: aes_block = {index_q[7:0], index_q[15:8], 16'h0, 8'h80, 88'h0} ^ cmac_k2_q;
      STEP_SEAL_MAC, STEP_OPEN_MAC: begin
        aes_block = s2v_x_q ^ text_block ^ (last_block ? (s2v_d_q ^ cmac_k1_q) : 128'h0);
      end
      STEP_SEAL_CTR, STEP_OPEN_CTR: begin
        aes_key   = ctr_key_q;
        aes_block = {siv_counter[127:32], siv_counter[31:0] + 32'(block_q)};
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

  // HMAC key of an HMAC SA, the bytes behind the 32-byte AES field
  assign hmac_request_valid = (step_q == STEP_HMAC_REQUEST);
  assign hmac_request_auth = auth_q;
  assign hmac_request_key = text_q[KEY_TEXT_W-257-:AUTH_STATE_W] & hmac_key_mask;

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
      semiblock_q <= '0;
      block_q <= '0;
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
            block_q <= '0;
            if (!loaded_q) begin
              step_q <= STEP_FINISH;
            end else if (request_seal) begin
              step_q <= STEP_UNWRAP;
              unwrap_step_q <= 7'(6 * staged_semiblocks(request_auth));
              semiblock_q <= staged_semiblocks(request_auth) - 4'd1;
              issue_q <= 1'b1;
            end else begin
              step_q  <= STEP_SIV_AD;
              issue_q <= 1'b1;
            end
          end
        end
        STEP_UNWRAP_CHECK: begin
          ok_q <= unwrap_good;
          if (!unwrap_good) begin
            step_q <= STEP_FINISH;
          end else if (auth_q != AUTH_NONE) begin
            step_q <= STEP_HMAC_REQUEST;
          end else begin
            step_q  <= STEP_SIV_AD;
            issue_q <= 1'b1;
          end
        end
        STEP_HMAC_REQUEST: begin
          if (hmac_request_ready) begin
            step_q <= STEP_HMAC_WAIT;
          end
        end
        STEP_HMAC_WAIT: begin
          if (hmac_result_valid) begin
            step_q  <= STEP_SIV_AD;
            issue_q <= 1'b1;
          end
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
              STEP_CMAC_L:  step_q <= STEP_CMAC_ZERO;
              STEP_CMAC_ZERO: begin
                step_q   <= STEP_IDLE;
                issue_q  <= 1'b0;
                loaded_q <= !load_pending_q;
              end
              STEP_UNWRAP: begin
                unwrap_step_q <= unwrap_step_q - 7'd1;
                semiblock_q   <= (semiblock_q == '0) ? semiblocks_q - 4'd1 : semiblock_q - 4'd1;
                if (unwrap_step_q == 7'd1) begin
                  step_q  <= STEP_UNWRAP_CHECK;
                  issue_q <= 1'b0;
                end
              end
              STEP_SIV_AD:  step_q <= seal_q ? STEP_SEAL_MAC : STEP_OPEN_CTR;
              STEP_SEAL_MAC, STEP_SEAL_CTR, STEP_OPEN_CTR: begin
                block_q <= last_block ? '0 : block_q + 4'd1;
                if (last_block) begin
                  unique case (step_q)
                    STEP_SEAL_MAC: step_q <= STEP_SEAL_CTR;
                    STEP_SEAL_CTR: step_q <= STEP_HASH_KEY;
                    default: step_q <= STEP_OPEN_MAC;
                  endcase
                end
              end
              STEP_OPEN_MAC: begin
                block_q <= last_block ? '0 : block_q + 4'd1;
                if (last_block && aes_out == siv_q) begin
                  step_q <= STEP_HASH_KEY;
                end else if (last_block) begin
                  step_q <= STEP_FINISH;
                  issue_q <= 1'b0;
                  ok_q <= 1'b0;
                end
              end
              // HMAC SAs use no H powers
              STEP_HASH_KEY: begin
                if (auth_q == AUTH_NONE) begin
                  step_q <= STEP_POWER_2;
                end else begin
                  step_q  <= STEP_FINISH;
                  issue_q <= 1'b0;
                end
              end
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
      auth_q <= request_auth;
      blocks_q <= sealed_blocks(request_auth);
      semiblocks_q <= staged_semiblocks(request_auth);
      siv_q <= request_blob[KEY_BLOB_W-1-:128];
      text_q <= request_blob[KEY_TEXT_W-1:0];
      unwrap_a_q <= request_blob[KEY_BLOB_W-1-:64];
      if (request_seal) begin
        text_q <= request_blob[KEY_BLOB_W-65-:KEY_TEXT_W];
      end
    end

    // The states overwrite the HMAC key behind the AES field
    if ((step_q == STEP_HMAC_WAIT) && hmac_result_valid) begin
      if (wide_auth) begin
        text_q[KEY_TEXT_W-257-:1024] <= {hmac_result_inner, hmac_result_outer};
      end else begin
        text_q[KEY_TEXT_W-257-:512] <= {hmac_result_inner[511:256], hmac_result_outer[511:256]};
      end
    end

    if (keys_aes_done) begin
      unique case (step_q)
        STEP_UNWRAP: begin
          unwrap_a_q <= aes_out[127:64];
          text_q[KEY_TEXT_W-1-64*semiblock_q-:64] <= aes_out[63:0];
        end
        STEP_SIV_AD: begin
          s2v_d_q <= s2v_zero_q ^ aes_out;
          s2v_x_q <= '0;
        end
        STEP_SEAL_MAC: begin
          s2v_x_q <= aes_out;
          if (last_block) begin
            siv_q <= aes_out;
          end
        end
        STEP_OPEN_MAC: begin
          s2v_x_q <= aes_out;
          if (last_block) begin
            cipher_key_q <= text_q[KEY_TEXT_W-1-:256];
          end
        end
        STEP_SEAL_CTR: begin
          text_q[KEY_TEXT_W-1-128*block_q-:128] <= text_block ^ aes_out;
          if (block_q == 4'd0) begin
            cipher_key_q[255:128] <= text_block;
          end
          if (block_q == 4'd1) begin
            cipher_key_q[127:0] <= text_block;
          end
        end
        STEP_OPEN_CTR: text_q[KEY_TEXT_W-1-128*block_q-:128] <= text_block ^ aes_out;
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

    // Zeroize leaves no key material behind in the request registers
    if (zeroize) begin
      text_q <= '0;
      cipher_key_q <= '0;
    end
  end

  assign key_loaded = loaded_q;
  assign result_valid = result_valid_q;
  assign result_ok = ok_q;
  assign result_blob = seal_q ? ({siv_q, text_q} & blob_mask) : '0;
  assign result_keys = '{
          cipher_key: cipher_key_q & key_mask,
          decrypt_key: decrypt_key_q,
          hash_h1: hash_h1_q,
          hash_h2: hash_h2_q,
          hash_h3: hash_h3_q,
          hash_h4: hash_h4_q
      };

  // The states of an opened HMAC SA, left-aligned as the ESP engine uses them
  always_comb begin
    result_auth = '0;
    if (wide_auth) begin
      result_auth = '{inner_state: text_q[KEY_TEXT_W-257-:512], outer_state: text_q[511:0]};
    end else if (auth_q != AUTH_NONE) begin
      result_auth = '{
          inner_state: {text_q[KEY_TEXT_W-257-:256], 256'h0},
          outer_state: {text_q[KEY_TEXT_W-513-:256], 256'h0}
      };
    end
  end

endmodule
