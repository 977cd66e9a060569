// Iterative AES core, one round per cycle
//
// The core runs one AES block at a time, encrypting or decrypting with a 128, 192 or
// 256-bit key, and expands the key schedule on the fly four words per round. The schedule
// runs one round ahead of the data, so each round reads its key from a register. The first
// key step is taken from the key port in the start cycle. Decryption starts from the last
// Nk words of the schedule and runs the expansion backwards, and an encryption leaves
// those words on key_last so callers can keep them.
module arr_aes_iter
  import arr_pkg::*;
(
    input  logic              clk,
    // The bound checker samples rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              start,
    input  logic              decrypt,
    input  key_size_e         key_size,
    input  logic      [255:0] key,
    input  logic      [127:0] block_in,
    output logic              busy,
    output logic              done,
    output logic      [127:0] block_out,
    output logic      [255:0] key_last
);

  // verilog_format: off
  localparam logic [7:0] SBOX[256] = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
      8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0, 8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
      8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
      8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0, 8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
      8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
      8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5, 8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
      8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
      8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c, 8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
      8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
      8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e, 8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
      8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };

  localparam logic [7:0] INV_SBOX[256] = '{
      8'h52, 8'h09, 8'h6a, 8'hd5, 8'h30, 8'h36, 8'ha5, 8'h38, 8'hbf, 8'h40, 8'ha3, 8'h9e, 8'h81, 8'hf3, 8'hd7, 8'hfb,
      8'h7c, 8'he3, 8'h39, 8'h82, 8'h9b, 8'h2f, 8'hff, 8'h87, 8'h34, 8'h8e, 8'h43, 8'h44, 8'hc4, 8'hde, 8'he9, 8'hcb,
      8'h54, 8'h7b, 8'h94, 8'h32, 8'ha6, 8'hc2, 8'h23, 8'h3d, 8'hee, 8'h4c, 8'h95, 8'h0b, 8'h42, 8'hfa, 8'hc3, 8'h4e,
      8'h08, 8'h2e, 8'ha1, 8'h66, 8'h28, 8'hd9, 8'h24, 8'hb2, 8'h76, 8'h5b, 8'ha2, 8'h49, 8'h6d, 8'h8b, 8'hd1, 8'h25,
      8'h72, 8'hf8, 8'hf6, 8'h64, 8'h86, 8'h68, 8'h98, 8'h16, 8'hd4, 8'ha4, 8'h5c, 8'hcc, 8'h5d, 8'h65, 8'hb6, 8'h92,
      8'h6c, 8'h70, 8'h48, 8'h50, 8'hfd, 8'hed, 8'hb9, 8'hda, 8'h5e, 8'h15, 8'h46, 8'h57, 8'ha7, 8'h8d, 8'h9d, 8'h84,
      8'h90, 8'hd8, 8'hab, 8'h00, 8'h8c, 8'hbc, 8'hd3, 8'h0a, 8'hf7, 8'he4, 8'h58, 8'h05, 8'hb8, 8'hb3, 8'h45, 8'h06,
      8'hd0, 8'h2c, 8'h1e, 8'h8f, 8'hca, 8'h3f, 8'h0f, 8'h02, 8'hc1, 8'haf, 8'hbd, 8'h03, 8'h01, 8'h13, 8'h8a, 8'h6b,
      8'h3a, 8'h91, 8'h11, 8'h41, 8'h4f, 8'h67, 8'hdc, 8'hea, 8'h97, 8'hf2, 8'hcf, 8'hce, 8'hf0, 8'hb4, 8'he6, 8'h73,
      8'h96, 8'hac, 8'h74, 8'h22, 8'he7, 8'had, 8'h35, 8'h85, 8'he2, 8'hf9, 8'h37, 8'he8, 8'h1c, 8'h75, 8'hdf, 8'h6e,
      8'h47, 8'hf1, 8'h1a, 8'h71, 8'h1d, 8'h29, 8'hc5, 8'h89, 8'h6f, 8'hb7, 8'h62, 8'h0e, 8'haa, 8'h18, 8'hbe, 8'h1b,
      8'hfc, 8'h56, 8'h3e, 8'h4b, 8'hc6, 8'hd2, 8'h79, 8'h20, 8'h9a, 8'hdb, 8'hc0, 8'hfe, 8'h78, 8'hcd, 8'h5a, 8'hf4,
      8'h1f, 8'hdd, 8'ha8, 8'h33, 8'h88, 8'h07, 8'hc7, 8'h31, 8'hb1, 8'h12, 8'h10, 8'h59, 8'h27, 8'h80, 8'hec, 8'h5f,
      8'h60, 8'h51, 8'h7f, 8'ha9, 8'h19, 8'hb5, 8'h4a, 8'h0d, 8'h2d, 8'he5, 8'h7a, 8'h9f, 8'h93, 8'hc9, 8'h9c, 8'hef,
      8'ha0, 8'he0, 8'h3b, 8'h4d, 8'hae, 8'h2a, 8'hf5, 8'hb0, 8'hc8, 8'heb, 8'hbb, 8'h3c, 8'h83, 8'h53, 8'h99, 8'h61,
      8'h17, 8'h2b, 8'h04, 8'h7e, 8'hba, 8'h77, 8'hd6, 8'h26, 8'he1, 8'h69, 8'h14, 8'h63, 8'h55, 8'h21, 8'h0c, 8'h7d
  };
  // verilog_format: on

  typedef struct packed {
    logic [7:0][31:0] window;
    logic [2:0]       phase;
    logic [7:0]       rcon;
  } key_state_t;

  logic [127:0] state_q;
  logic [3:0][31:0] round_key_q;
  logic [7:0][31:0] window_q;
  logic [2:0] phase_q;
  logic [7:0] rcon_q;
  logic [3:0] round_q;
  logic last_round_q;
  logic decrypt_q;
  key_size_e key_size_q;
  logic busy_q;
  logic done_q;

  logic accept;
  logic [3:0] nr;
  logic key_step_last;

  // The first key step works on the ports and the others on the registers, so the start
  // decision only picks between two finished results
  key_state_t start_key;
  key_state_t first_key;
  key_state_t run_key;
  logic [3:0][31:0] first_round_key;
  logic [3:0][31:0] run_round_key;

  logic [127:0] round_out;
  logic [127:0] start_state;
  logic [7:0][31:0] key_words;

  // Byte helpers
  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [7:0] xtime_inverse(logic [7:0] value);
    return value[0] ? ({1'b0, value[7:1]} ^ 8'h8d) : {1'b0, value[7:1]};
  endfunction

  function automatic logic [31:0] sub_word(logic [31:0] value);
    return {SBOX[value[31:24]], SBOX[value[23:16]], SBOX[value[15:8]], SBOX[value[7:0]]};
  endfunction

  function automatic logic [7:0] byte_of(logic [127:0] block, int unsigned index);
    return block[127-8*index-:8];
  endfunction

  function automatic logic [31:0] mix_column(logic [31:0] column);
    logic [7:0] a0, a1, a2, a3;
    a0 = column[31:24];
    a1 = column[23:16];
    a2 = column[15:8];
    a3 = column[7:0];
    return {
      xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
      a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
      a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
      xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
    };
  endfunction

  function automatic logic [31:0] mix_column_inverse(logic [31:0] column);
    logic [7:0] a  [4];
    logic [7:0] x2 [4];
    logic [7:0] x4 [4];
    logic [7:0] x8 [4];
    logic [7:0] m9 [4];
    logic [7:0] m11[4];
    logic [7:0] m13[4];
    logic [7:0] m14[4];
    for (int i = 0; i < 4; i++) begin
      a[i]   = column[31-8*i-:8];
      x2[i]  = xtime(a[i]);
      x4[i]  = xtime(x2[i]);
      x8[i]  = xtime(x4[i]);
      m9[i]  = x8[i] ^ a[i];
      m11[i] = x8[i] ^ x2[i] ^ a[i];
      m13[i] = x8[i] ^ x4[i] ^ a[i];
      m14[i] = x8[i] ^ x4[i] ^ x2[i];
    end
    return {
      m14[0] ^ m11[1] ^ m13[2] ^ m9[3],
      m9[0] ^ m14[1] ^ m11[2] ^ m13[3],
      m13[0] ^ m9[1] ^ m14[2] ^ m11[3],
      m11[0] ^ m13[1] ^ m9[2] ^ m14[3]
    };
  endfunction

  function automatic logic [3:0] words_of(input key_size_e size);
    unique case (size)
      KEY_128: return 4'd4;
      KEY_192: return 4'd6;
      default: return 4'd8;
    endcase
  endfunction

  // One step of the key schedule, four words forward or backward. The schedule runs Nk
  // words ahead at AES-256 and two words behind at AES-192 when the key is loaded, so only
  // the first step generates 0 or 2 words. At most one word of a step is substituted, so
  // one substitution unit serves it, fed by the plain XOR chain ahead of that word.
  function automatic key_state_t key_step(input logic backward, input key_size_e size,
                                          input logic first, input key_state_t current);
    key_state_t next;
    int unsigned count;
    logic [2:0] generate_count;
    logic [3:0] full_step;
    logic [3:0] sub_step;
    logic substitute;
    logic rotate;
    logic [1:0] special;
    logic [3:0][31:0] plain;
    logic [3:0][31:0] words;
    logic [31:0] previous;
    logic [31:0] sub_in;
    logic [31:0] sub_out;
    logic [4:0] sum;

    count = 32'(words_of(size));
    generate_count = 3'd4;
    if (first && count == 6) begin
      generate_count = 3'd2;
    end
    if (first && count == 8) begin
      generate_count = 3'd0;
    end

    // Which word takes the rotate-substitute or the substitute step
    substitute = 1'b0;
    rotate = 1'b0;
    special = '0;
    for (int j = 0; j < 4; j++) begin
      if (backward) begin
        full_step[j] = (32'(current.phase) == j);
        sub_step[j]  = (count == 8) && (32'(current.phase) == j + 4);
      end else begin
        full_step[j] = (32'(current.phase) + j == 0) || (32'(current.phase) + j == count);
        sub_step[j]  = (count == 8) && (32'(current.phase) + j == 4);
      end
      if ((full_step[j] || sub_step[j]) && 3'(j) < generate_count) begin
        substitute = 1'b1;
        rotate = full_step[j];
        special = 2'(j);
      end
    end

    // Words as they would be with no substitution, enough to feed the one that has it
    for (int j = 0; j < 4; j++) begin
      if (backward) begin
        previous = (count == 4 && j == 3) ? plain[0] : current.window[count-2-j];
        plain[j] = current.window[count-1-j] ^ previous;
      end else begin
        previous = (j == 0) ? current.window[7] : plain[j-1];
        plain[j] = current.window[8-count+j] ^ previous;
      end
    end

    sub_in = '0;
    for (int j = 0; j < 4; j++) begin
      if (special == 2'(j)) begin
        if (backward) begin
          sub_in = (count == 4 && j == 3) ? plain[0] : current.window[count-2-j];
        end else begin
          sub_in = (j == 0) ? current.window[7] : plain[j-1];
        end
      end
    end
    sub_out = rotate ? sub_word({sub_in[23:0], sub_in[31:24]}) ^ {current.rcon, 24'h0} :
        sub_word(sub_in);

    for (int j = 0; j < 4; j++) begin
      if (backward) begin
        previous = (count == 4 && j == 3) ? words[0] : current.window[count-2-j];
      end else begin
        previous = (j == 0) ? current.window[7] : words[j-1];
      end
      if (substitute && special == 2'(j)) begin
        previous = sub_out;
      end
      words[j] = (backward ? current.window[count-1-j] : current.window[8-count+j]) ^ previous;
    end

    // Window shift
    next.window = current.window;
    for (int p = 0; p < 8; p++) begin
      if (!backward && generate_count == 3'd4) begin
        next.window[p] = (p < 4) ? current.window[p+4] : words[p-4];
      end else if (!backward && generate_count == 3'd2) begin
        next.window[p] = (p < 6) ? current.window[p+2] : words[p-6];
      end else if (backward && generate_count == 3'd4) begin
        next.window[p] = (p < 4) ? words[3-p] : current.window[p-4];
      end else if (backward && generate_count == 3'd2) begin
        next.window[p] = (p < 2) ? words[1-p] : current.window[p-2];
      end
    end

    if (backward) begin
      sum = {2'b0, current.phase} + 5'(count) - 5'(generate_count);
    end else begin
      sum = {2'b0, current.phase} + 5'(generate_count);
    end
    next.phase = (sum >= 5'(count)) ? 3'(sum - 5'(count)) : 3'(sum);

    next.rcon  = current.rcon;
    if (substitute && rotate) begin
      next.rcon = backward ? xtime_inverse(current.rcon) : xtime(current.rcon);
    end
    return next;
  endfunction

  function automatic logic [3:0][31:0] round_key_of(input logic backward,
                                                    input logic [7:0][31:0] window);
    logic [3:0][31:0] round_key;
    for (int i = 0; i < 4; i++) begin
      round_key[3-i] = backward ? window[i] : window[4+i];
    end
    return round_key;
  endfunction

  assign accept = start && !busy_q;
  assign nr = 4'(words_of(key_size_q) + 4'd6);

  always_comb begin
    first_key = key_step(decrypt, key_size, 1'b1, start_key);
    run_key =
        key_step(decrypt_q, key_size_q, 1'b0, '{window: window_q, phase: phase_q, rcon: rcon_q});
    first_round_key = round_key_of(decrypt, first_key.window);
    run_round_key = round_key_of(decrypt_q, run_key.window);
  end

  // Round datapath
  always_comb begin
    logic [127:0] substituted;
    logic [127:0] mixed;
    logic [127:0] keyed;
    substituted = '0;
    mixed = '0;
    keyed = '0;
    if (!decrypt_q) begin
      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < 4; r++) begin
          substituted[127-8*(4*c+r)-:8] = SBOX[byte_of(state_q, 4*((c+r)%4)+r)];
        end
      end
      for (int c = 0; c < 4; c++) begin
        mixed[127-32*c-:32] = last_round_q ? substituted[127-32*c-:32] :
            mix_column(substituted[127-32*c-:32]);
      end
      round_out = mixed ^ round_key_q;
    end else begin
      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < 4; r++) begin
          substituted[127-8*(4*c+r)-:8] = INV_SBOX[byte_of(state_q, 4*((c-r+4)%4)+r)];
        end
      end
      keyed = substituted ^ round_key_q;
      for (int c = 0; c < 4; c++) begin
        mixed[127-32*c-:32] = last_round_q ? keyed[127-32*c-:32] :
            mix_column_inverse(keyed[127-32*c-:32]);
      end
      round_out = mixed;
    end
  end

  // Initial key addition and window load
  always_comb begin
    key_words = key;
    start_key.window = '0;
    start_key.phase = decrypt ? 3'd3 : 3'd0;
    start_state = block_in;
    unique case (key_size)
      KEY_128: begin
        for (int i = 0; i < 4; i++) begin
          start_key.window[decrypt?i : 4+i] = key_words[7-i];
        end
        start_state = block_in ^ key[255:128];
        start_key.rcon = decrypt ? 8'h36 : 8'h01;
      end
      KEY_192: begin
        for (int i = 0; i < 6; i++) begin
          start_key.window[decrypt?i : 2+i] = key_words[7-i];
        end
        start_state = block_in ^ (decrypt ? key[191:64] : key[255:128]);
        start_key.rcon = decrypt ? 8'h80 : 8'h01;
      end
      default: begin
        for (int i = 0; i < 8; i++) begin
          start_key.window[i] = key_words[7-i];
        end
        start_state = block_in ^ (decrypt ? key[127:0] : key[255:128]);
        start_key.rcon = decrypt ? 8'h40 : 8'h01;
      end
    endcase
  end

  // The last key step comes one cycle before the last round
  assign key_step_last = busy_q && (round_q + 4'd1 == nr);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      round_q <= '0;
      last_round_q <= 1'b0;
      phase_q <= '0;
      rcon_q <= '0;
      decrypt_q <= 1'b0;
      key_size_q <= KEY_128;
    end else begin
      done_q <= busy_q && last_round_q;
      if (accept) begin
        busy_q <= 1'b1;
        round_q <= 4'd1;
        last_round_q <= 1'b0;
        decrypt_q <= decrypt;
        key_size_q <= key_size;
        phase_q <= first_key.phase;
        rcon_q <= first_key.rcon;
      end else if (busy_q) begin
        round_q <= round_q + 4'd1;
        last_round_q <= key_step_last;
        phase_q <= run_key.phase;
        rcon_q <= run_key.rcon;
        if (last_round_q) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (accept) begin
      state_q <= start_state;
    end else if (busy_q) begin
      state_q <= round_out;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      window_q <= first_key.window;
      round_key_q <= first_round_key;
    end else if (busy_q && !last_round_q) begin
      window_q <= run_key.window;
      round_key_q <= run_round_key;
    end
  end

  always_ff @(posedge clk) begin
    if (key_step_last && !decrypt_q) begin
      unique case (key_size_q)
        KEY_128:
        key_last <= {
          run_key.window[4], run_key.window[5], run_key.window[6], run_key.window[7], 128'h0
        };
        KEY_192:
        key_last <= {
          run_key.window[2],
          run_key.window[3],
          run_key.window[4],
          run_key.window[5],
          run_key.window[6],
          run_key.window[7],
          64'h0
        };
        default:
        key_last <= {
          run_key.window[0],
          run_key.window[1],
          run_key.window[2],
          run_key.window[3],
          run_key.window[4],
          run_key.window[5],
          run_key.window[6],
          run_key.window[7]
        };
      endcase
    end
  end

  assign busy = busy_q;
  assign done = done_q;
  assign block_out = state_q;

endmodule
