// One round of on-the-fly key expansion for one key size and direction. At most one word of
// a round needs SubWord, so the step asks its round for that substitution instead of holding
// S-boxes of its own.
module arr_aes_key_step #(
    parameter int NK = 8,
    parameter int ROUND = 1,
    parameter bit BACKWARD = 1'b0
) (
    input  logic [255:0] window,
    output logic [ 31:0] substitute_request,
    input  logic [ 31:0] substituted,
    output logic [255:0] next_window
);

  import arr_aes_pkg::*;

  localparam int NR = NK + 6;
  localparam bit ACTIVE = (ROUND >= 1) && (ROUND <= NR);

  // Forward the window holds w[count-8 .. count-1] and the round key is its low half.
  // Backward it holds w[count .. count+7] and the round key is its high half.
  localparam int COUNT = BACKWARD ? ((ROUND == 1) ? 4 * (NR + 1) - NK : 4 * (NR - ROUND + 1))
                                  : ((ROUND == 1) ? NK : 4 * ROUND);
  localparam int TARGET = BACKWARD ? 4 * (NR - ROUND) : 4 * ROUND + 4;
  localparam int SHIFT = BACKWARD ? COUNT - TARGET : TARGET - COUNT;

  // Schedule index of the word made in slot k of this round
  function automatic int schedule_index(input int slot);
    return BACKWARD ? COUNT - 1 - slot + NK : COUNT + slot;
  endfunction

  function automatic bit slot_used(input int slot);
    return BACKWARD ? (COUNT - 1 - slot >= TARGET) : (COUNT + slot < TARGET);
  endfunction

  function automatic int substitute_slot();
    int index;
    if (!ACTIVE) begin
      return -1;
    end
    for (int slot = 0; slot < 4; slot++) begin
      index = schedule_index(slot);
      if (slot_used(slot) && (index % NK == 0 || (NK == 8 && index % NK == 4))) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic logic [7:0] round_constant(input int slot);
    if (slot < 0 || schedule_index(slot) % NK != 0) begin
      return 8'h00;
    end
    return RCON[schedule_index(slot)/NK];
  endfunction

  localparam int SLOT = substitute_slot();
  localparam bit ROTATE = (SLOT >= 0) && (schedule_index(SLOT) % NK == 0);
  localparam logic [7:0] ROUND_CONSTANT = round_constant(SLOT);

  // Window words sit at 0..7 forward and 4..11 backward. Each new word is the word NK places
  // away XORed with its neighbour, or with the substituted word in slot SLOT.
  function automatic void expand(input logic [255:0] window_words,
                                 input logic [31:0] substituted_word,
                                 output logic [31:0] words[12]);
    logic [31:0] feedback;
    for (int k = 0; k < 12; k++) begin
      words[k] = '0;
    end
    for (int k = 0; k < 8; k++) begin
      words[k+(BACKWARD?4 : 0)] = window_words[255-32*k-:32];
    end
    for (int slot = 0; slot < 4; slot++) begin
      if (slot_used(slot)) begin
        if (BACKWARD) begin
          feedback = (slot == SLOT) ? substituted_word ^ {ROUND_CONSTANT, 24'h0} : words[2-slot+NK];
          words[3-slot] = words[3-slot+NK] ^ feedback;
        end else begin
          feedback = (slot == SLOT) ? substituted_word ^ {ROUND_CONSTANT, 24'h0} : words[7+slot];
          words[8+slot] = words[8+slot-NK] ^ feedback;
        end
      end
    end
  endfunction

  // The word to substitute comes before its slot in the chain, so it never depends on the
  // substitution itself.
  function automatic logic [31:0] request_word(input logic [255:0] window_words);
    logic [31:0] words  [12];
    logic [31:0] source;
    expand(window_words, 32'h0, words);
    source = words[BACKWARD?(2-SLOT+NK) : (7+SLOT)];
    return ROTATE ? {source[23:0], source[31:24]} : source;
  endfunction

  function automatic logic [255:0] advance(input logic [255:0] window_words,
                                           input logic [31:0] substituted_word);
    logic [ 31:0] words  [12];
    logic [255:0] result;
    expand(window_words, substituted_word, words);
    for (int k = 0; k < 8; k++) begin
      result[255-32*k-:32] = words[k+(BACKWARD?4-SHIFT : SHIFT)];
    end
    return result;
  endfunction

  if (SLOT < 0) begin : gen_linear
    logic unused_substituted;
    assign unused_substituted = ^substituted;
    assign substitute_request = '0;
    assign next_window = ACTIVE ? advance(window, 32'h0) : window;
  end else begin : gen_substitute
    assign substitute_request = request_word(window);
    assign next_window = advance(window, substituted);
  end

endmodule
