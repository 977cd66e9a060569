// Key unwrap server for the PKA. We take a wrapped key record 64 bits at a time into a RAM,
// run the six passes of AES Key Wrap with Padding (RFC 5649) in place on the key store's
// AES core under the device key, check the integrity value, and return the plaintext
// words in order. Each word is cleared in the RAM as it leaves, and the last carries the
// result of the check.
module arr_sa_unwrap
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                key_loaded,
    input  logic                req_valid,
    output logic                req_ready,
    input  unwrap_in_t          req,
    output logic                rsp_valid,
    input  logic                rsp_ready,
    output unwrap_out_t         rsp,
    output logic                aes_valid,
    input  logic                aes_ready,
    output logic        [127:0] aes_block,
    input  logic                aes_done,
    input  logic        [127:0] aes_out
);

  localparam int unsigned STEP_W = UNWRAP_INDEX_W + 3;
  localparam int unsigned COUNT_W = UNWRAP_INDEX_W + 1;
  localparam int unsigned OUT_DEPTH = 2;

  typedef enum logic [2:0] {
    STATE_LOAD,
    STATE_READ,
    STATE_ISSUE,
    STATE_WAIT,
    STATE_CHECK,
    STATE_OUTPUT
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] word_count;
  logic overflow;
  logic key_lost;
  logic fail;
  logic [UNWRAP_INDEX_W-1:0] semiblocks;
  logic [UNWRAP_INDEX_W-1:0] index;
  logic [STEP_W-1:0] step;
  logic [UNWRAP_WORD_W-1:0] integrity;
  logic [UNWRAP_WORD_W-1:0] last_semiblock;
  logic [UNWRAP_INDEX_W-1:0] out_index;
  logic [UNWRAP_INDEX_W-1:0] out_words;

  // RAM ports
  logic ram_write_enable;
  logic [UNWRAP_INDEX_W-1:0] ram_write_addr;
  logic [UNWRAP_WORD_W-1:0] ram_write_data;
  logic ram_read_enable;
  logic [UNWRAP_INDEX_W-1:0] ram_read_addr;
  logic [UNWRAP_WORD_W-1:0] ram_read_data;

  // Output queue
  logic out_push;
  logic out_ready;
  logic out_read_pending;
  logic [$clog2(OUT_DEPTH + 1)-1:0] out_count;
  unwrap_out_t out_word;

  function automatic logic [UNWRAP_WORD_W-1:0] swap8(logic [UNWRAP_WORD_W-1:0] value);
    logic [UNWRAP_WORD_W-1:0] result;
    for (int i = 0; i < UNWRAP_WORD_W / 8; i++) begin
      result[8*i+:8] = value[UNWRAP_WORD_W-1-8*i-:8];
    end
    return result;
  endfunction

  // Integrity check of RFC 5649: the ICV, a length in the last semiblock and zero padding
  logic [31:0] message_length;
  logic [COUNT_W+2:0] padded_length;
  logic [3:0] pad_bytes;
  logic length_ok;
  logic padding_ok;
  logic [UNWRAP_WORD_W-1:0] pad_mask;

  assign message_length = integrity[31:0];
  assign padded_length = {1'b0, semiblocks, 3'b000};
  assign length_ok = (integrity[63:32] == KWP_ICV) && (message_length <= 32'(padded_length))
      && (message_length + 32'd8 > 32'(padded_length));
  assign pad_bytes = 4'(32'(padded_length) - message_length);
  assign pad_mask = (UNWRAP_WORD_W'(1) << {pad_bytes, 3'b000}) - 1'b1;
  assign padding_ok = (last_semiblock & pad_mask) == '0;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_LOAD;
      word_count <= '0;
      overflow <= 1'b0;
      key_lost <= 1'b0;
      fail <= 1'b0;
      semiblocks <= '0;
      index <= '0;
      step <= '0;
      out_index <= '0;
      out_words <= '0;
    end else begin
      unique case (state)
        STATE_LOAD: begin
          if (req_valid && req_ready) begin
            if (word_count == COUNT_W'(UNWRAP_DEPTH)) begin
              overflow <= 1'b1;
            end else begin
              word_count <= word_count + 1'b1;
            end
            if (req.last) begin
              state <= STATE_READ;
            end
          end
        end
        STATE_READ: begin
          // First pass over a new blob: size it, or fail at once
          if (step == '0) begin
            semiblocks <= UNWRAP_INDEX_W'(word_count - 1'b1);
            index <= UNWRAP_INDEX_W'(word_count - 1'b1);
            step <= (STEP_W'(word_count - 1'b1) << 2) + (STEP_W'(word_count - 1'b1) << 1);
            if (word_count < COUNT_W'(3) || overflow || !key_loaded) begin
              fail <= 1'b1;
              state <= STATE_OUTPUT;
              out_index <= '0;
              out_words <= (word_count < COUNT_W'(2)) ? UNWRAP_INDEX_W'(1)
                  : UNWRAP_INDEX_W'(word_count - 1'b1);
            end
          end else begin
            state <= STATE_ISSUE;
          end
        end
        STATE_ISSUE: begin
          if (aes_ready) begin
            state <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (aes_done) begin
            step  <= step - 1'b1;
            index <= (index == UNWRAP_INDEX_W'(1)) ? semiblocks : index - 1'b1;
            state <= (step == STEP_W'(1)) ? STATE_CHECK : STATE_READ;
          end
        end
        STATE_CHECK: begin
          fail <= key_lost || !length_ok || !padding_ok;
          state <= STATE_OUTPUT;
          out_index <= '0;
          out_words <= semiblocks;
        end
        STATE_OUTPUT: begin
          if (out_push && out_word.last) begin
            state <= STATE_LOAD;
            word_count <= '0;
            overflow <= 1'b0;
            key_lost <= 1'b0;
            fail <= 1'b0;
            step <= '0;
          end
          if (ram_read_enable) begin
            out_index <= out_index + 1'b1;
          end
        end
        default: state <= STATE_LOAD;
      endcase

      // A zeroize or a new device key during the passes fails the unwrap
      if (state != STATE_LOAD && state != STATE_OUTPUT && !key_loaded) begin
        key_lost <= 1'b1;
      end
    end
  end

  // The running integrity value and the final last semiblock, for the check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrity <= '0;
      last_semiblock <= '0;
    end else begin
      if (state == STATE_LOAD && req_valid && req_ready && word_count == '0) begin
        integrity <= swap8(req.data);
      end
      if (state == STATE_WAIT && aes_done) begin
        integrity <= aes_out[127:64];
        if (index == semiblocks) begin
          last_semiblock <= aes_out[63:0];
        end
      end
      if (state == STATE_OUTPUT) begin
        integrity <= '0;
        last_semiblock <= '0;
      end
    end
  end

  assign req_ready = (state == STATE_LOAD);

  // Decrypt requests: (A xor t) | R[i], with R[i] from the RAM read in STATE_READ
  assign aes_valid = (state == STATE_ISSUE);
  assign aes_block = {integrity ^ UNWRAP_WORD_W'(step), ram_read_data};

  // RAM: blob words in, passes in place, words cleared on their way out
  always_comb begin
    ram_write_enable = 1'b0;
    ram_write_addr   = '0;
    ram_write_data   = '0;
    if (state == STATE_LOAD && req_valid && req_ready && word_count != COUNT_W'(UNWRAP_DEPTH)) begin
      ram_write_enable = 1'b1;
      ram_write_addr   = UNWRAP_INDEX_W'(word_count);
      ram_write_data   = swap8(req.data);
    end else if (state == STATE_WAIT && aes_done) begin
      ram_write_enable = 1'b1;
      ram_write_addr   = index;
      ram_write_data   = aes_out[63:0];
    end else if (ram_read_enable && state == STATE_OUTPUT) begin
      ram_write_enable = 1'b1;
      ram_write_addr   = ram_read_addr;
    end
  end

  assign ram_read_enable = (state == STATE_READ && step != '0)
      || (state == STATE_OUTPUT && out_index != out_words
          && (32'(out_count) + 32'(out_read_pending) < OUT_DEPTH));
  assign ram_read_addr = (state == STATE_OUTPUT) ? out_index + 1'b1 : index;

  arr_ram_1r1w #(
      .WIDTH(UNWRAP_WORD_W),
      .DEPTH(UNWRAP_DEPTH)
  ) blob_ram (
      .clk         (clk),
      .write_enable(ram_write_enable),
      .write_addr  (ram_write_addr),
      .write_data  (ram_write_data),
      .read_enable (ram_read_enable),
      .read_addr   (ram_read_addr),
      .read_data   (ram_read_data)
  );

  // Plaintext words back to the PKA. A failed unwrap returns zeros.
  logic out_last_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_pending <= 1'b0;
      out_last_pending <= 1'b0;
    end else begin
      out_read_pending <= ram_read_enable && (state == STATE_OUTPUT);
      out_last_pending <= (out_index + 1'b1 == out_words);
    end
  end

  assign out_push = out_read_pending;
  assign out_word.data = fail ? '0 : swap8(ram_read_data);
  assign out_word.last = out_last_pending;
  assign out_word.fail = fail && out_last_pending;

  arr_fifo #(
      .T    (unwrap_out_t),
      .DEPTH(OUT_DEPTH)
  ) out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_word),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (out_count)
  );

endmodule
