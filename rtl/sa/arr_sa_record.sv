// SA record data path for the miss engine
//
// We keep the fields of the record being read, check them, and build every beat the
// engine writes to the table: the open mark, the delete, the sa_add copy of the staged
// record with its sealed blob, and the first beat of a write-back. The engine sequences
// all of it, so this module holds data only.
module arr_sa_record
  import arr_pkg::*;
  import arr_sa_pkg::*;
#(
    parameter bit CHACHA_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              capture_valid,
    input  logic           [             3:0] capture_beat,
    input  logic           [  AXI_DATA_W-1:0] capture_data,
    input  logic                              key_capture,
    input  logic           [  KEY_BLOB_W-1:0] key_blob,
    input  logic           [    SA_IDX_W-1:0] sa_index,
    input  sa_op_e                            op,
    // Valid and dirty of the evicted word are not written back
    /* verilator lint_off UNUSEDSIGNAL */
    input  sa_state_word_t                    evict_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              evict_keep_open,
    input  logic                              stage_read,
    input  logic           [             3:0] stage_read_addr,
    input  logic           [             3:0] table_beat,
    output logic                              record_valid,
    output logic                              record_malformed,
    output logic                              record_open,
    output logic                              staged_malformed,
    output sa_params_t                        params,
    output sa_state_word_t                    install_word,
    output key_size_e                         key_size,
    output auth_e                             auth,
    output logic                              table_long,
    output logic           [  KEY_BLOB_W-1:0] key_request_blob,
    output logic           [  AXI_DATA_W-1:0] evict_beat,
    output logic           [  AXI_DATA_W-1:0] mark_beat,
    output logic           [  AXI_DATA_W-1:0] delete_beat,
    output logic           [  AXI_DATA_W-1:0] table_beat_data,
    output logic           [BEAT_COUNT_W-1:0] table_beat_bytes
);

  // Single-bit correction flags of the staging RAM are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Reserved record bytes are copied, not checked
  /* verilator lint_off UNUSEDSIGNAL */
  sa_rec_control_t control_q;
  sa_rec_lifetime_t lifetime_q;
  sa_rec_state_t record_state_q;
  logic [511:0] template_q;
  sa_rec_blob_head_t blob_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // Blob bytes 24 to 175 from beats 10 to 14. The sealed result of sa_add replaces the
  // staged blob here, because the wrapped one is not needed once the key engine has it.
  logic [KEY_BLOB_W-1:0] blob_q;
  logic stage_write;
  logic [AXI_DATA_W-1:0] stage_data;

  localparam int unsigned BLOB_BYTES = KEY_BLOB_W / 8;
  localparam int unsigned HEAD_BYTES = 24;

  function automatic logic [KEY_BLOB_W-1:0] reverse_bytes(logic [KEY_BLOB_W-1:0] value);
    logic [KEY_BLOB_W-1:0] result;
    for (int i = 0; i < BLOB_BYTES; i++) begin
      result[8*i+:8] = value[KEY_BLOB_W-1-8*i-:8];
    end
    return result;
  endfunction

  // Record capture
  always_ff @(posedge clk) begin
    if (capture_valid) begin
      unique case (capture_beat)
        4'd0: control_q <= capture_data;
        4'd1: lifetime_q <= capture_data;
        4'd2: record_state_q <= capture_data;
        4'd7: template_q[255:0] <= capture_data;
        4'd8: template_q[511:256] <= capture_data;
        4'd9: begin
          blob_head_q <= capture_data;
          blob_q[0+:8*HEAD_BYTES] <= capture_data[255-:8*HEAD_BYTES];
        end
        4'd10: blob_q[8*HEAD_BYTES+:256] <= capture_data;
        4'd11: blob_q[8*HEAD_BYTES+256+:256] <= capture_data;
        4'd12: blob_q[8*HEAD_BYTES+512+:256] <= capture_data;
        4'd13: blob_q[8*HEAD_BYTES+768+:256] <= capture_data;
        4'd14: blob_q[KEY_BLOB_W-1-:8*HEAD_BYTES] <= capture_data[8*HEAD_BYTES-1:0];
        default: ;
      endcase
    end
    if (key_capture) begin
      blob_q <= reverse_bytes(key_blob);
    end
  end

  // Checks. ChaCha20-Poly1305 takes a 256-bit key only, and NULL encryption key size 0.
  logic pair_bad;
  logic hmac_auth;
  logic [15:0] sealed_length;
  logic [15:0] wrapped_length;

  assign auth = auth_e'(control_q.auth);
  assign hmac_auth = (control_q.auth >= 8'(AUTH_SHA1_96)) && (control_q.auth <= 8'(AUTH_SHA512_256));
  assign table_long = hmac_auth;
  assign sealed_length = sealed_blob_bytes(auth);
  assign wrapped_length = wrapped_blob_bytes(auth);
  assign pair_bad = !(((control_q.cipher == 8'(CIPHER_AES_GCM)) && (control_q.auth == 8'(AUTH_NONE)) &&
                       (control_q.key_size <= 8'd2)) ||
                      (CHACHA_EN && (control_q.cipher == 8'(CIPHER_CHACHA)) &&
                       (control_q.auth == 8'(AUTH_NONE)) && (control_q.key_size == 8'(KEY_256))) ||
                      (((control_q.cipher == 8'(CIPHER_AES_CBC)) ||
                        (control_q.cipher == 8'(CIPHER_AES_CTR))) && hmac_auth &&
                       (control_q.key_size <= 8'd2)) ||
                      ((control_q.cipher == 8'(CIPHER_NULL)) && hmac_auth &&
                       (control_q.key_size == 8'(KEY_128))));
  assign record_valid = control_q.flags[SA_FLAG_VALID];
  assign record_malformed = (control_q.sa_index != 32'(sa_index)) ||
                            (record_state_q.sa_index != 32'(sa_index)) ||
                            (blob_head_q.format != BLOB_SEALED) ||
                            (blob_head_q.length != sealed_length) || pair_bad;
  assign record_open = record_state_q.state_flags[SA_STATE_OPEN] ||
                       record_state_q.state_flags[SA_STATE_POISONED];
  assign staged_malformed = !record_valid || (blob_head_q.format != BLOB_WRAPPED) ||
                            (blob_head_q.length != wrapped_length) || pair_bad;

  // Entry contents
  always_comb begin
    params = '{
        inbound: control_q.flags[SA_FLAG_INBOUND],
        tunnel: control_q.flags[SA_FLAG_TUNNEL],
        esn: control_q.flags[SA_FLAG_ESN],
        replay_enable: control_q.flags[SA_FLAG_REPLAY],
        outer_ipv6: control_q.flags[SA_FLAG_OUTER_IPV6],
        cipher: cipher_e'(control_q.cipher),
        auth: auth_e'(control_q.auth),
        key_size: key_size_e'(control_q.key_size[1:0]),
        spi: control_q.spi,
        salt: control_q.salt,
        soft_bytes: lifetime_q.soft_bytes,
        hard_bytes: lifetime_q.hard_bytes,
        soft_packets: lifetime_q.soft_packets,
        hard_packets: lifetime_q.hard_packets,
        tunnel_template: template_q
    };
    install_word = '{
        state: '{
            seq: record_state_q.seq,
            bytes: record_state_q.bytes,
            packets: record_state_q.packets,
            soft_fired: record_state_q.state_flags[SA_STATE_SOFT_FIRED]
        },
        sa_index: sa_index,
        valid: 1'b1,
        dirty: 1'b0
    };
  end

  // Key engine request, blob byte 0 in the top bits
  assign key_size = key_size_e'(control_q.key_size[1:0]);
  assign key_request_blob = reverse_bytes(blob_q);

  // Record bytes 64-95 of an evicted or flushed entry
  always_comb begin
    sa_rec_state_t beat;
    beat = '{
        sa_index: 32'(evict_word.sa_index),
        state_flags: {29'h0, evict_word.state.soft_fired, 1'b0, evict_keep_open},
        packets: evict_word.state.packets,
        bytes: evict_word.state.bytes,
        seq: evict_word.state.seq
    };
    evict_beat = beat;
  end

  // Open mark and delete
  always_comb begin
    sa_rec_state_t state_beat;
    state_beat = record_state_q;
    state_beat.state_flags[SA_STATE_OPEN] = 1'b1;
    mark_beat = state_beat;
    delete_beat = AXI_DATA_W'({control_q.flags[15:1], 1'b0});
  end

  // Staged record beats 0-8 for the table copy
  assign stage_write = capture_valid && (op == SA_OP_ADD) && (capture_beat < 4'd9);

  arr_sa_ecc_ram #(
      .DATA_W(AXI_DATA_W),
      .DEPTH (16)
  ) stage_ram (
      .clk         (clk),
      .write_enable(stage_write),
      .write_addr  (capture_beat),
      .write_data  (capture_data),
      .read_enable (stage_read),
      .read_addr   (stage_read_addr),
      .read_data   (stage_data),
      .single_error(),
      .double_error()
  );

  always_comb begin
    sa_rec_state_t state_beat;
    sa_rec_blob_head_t head_beat;
    table_beat_bytes = BEAT_COUNT_W'(32);
    head_beat = '{
        data_head: blob_q[0+:8*HEAD_BYTES],
        reserved_292: '0,
        format: BLOB_SEALED,
        length: sealed_length
    };
    state_beat = stage_data;
    state_beat.state_flags = '0;
    state_beat.sa_index = 32'(sa_index);
    unique case (table_beat)
      4'd2: table_beat_data = state_beat;
      4'd9: table_beat_data = head_beat;
      4'd10: table_beat_data = blob_q[8*HEAD_BYTES+:256];
      4'd11: table_beat_data = blob_q[8*HEAD_BYTES+256+:256];
      4'd12: table_beat_data = blob_q[8*HEAD_BYTES+512+:256];
      4'd13: table_beat_data = blob_q[8*HEAD_BYTES+768+:256];
      4'd14: table_beat_data = {64'h0, blob_q[KEY_BLOB_W-1-:8*HEAD_BYTES]};
      default: table_beat_data = stage_data;
    endcase

    // The last beat carries 24 bytes, so the record ends with its sealed blob
    if ((table_beat == 4'd10) && !table_long) begin
      table_beat_data  = {64'h0, blob_q[8*HEAD_BYTES+:192]};
      table_beat_bytes = BEAT_COUNT_W'(24);
    end else if (table_beat == 4'd14) begin
      table_beat_bytes = BEAT_COUNT_W'(24);
    end
  end

endmodule
