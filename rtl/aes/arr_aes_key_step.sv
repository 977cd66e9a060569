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
  // away XORed with its neighbour, or with the substituted word in slot SLOT. The words are
  // wired out per generate block rather than computed in a function, because Verilator inlines
  // such a function at every call and the lanes hold 84 steps each.
  localparam int BASE = BACKWARD ? 4 : 0;
  localparam logic [31:0] ROUND_CONSTANT_WORD = {ROUND_CONSTANT, 24'h0};

  if (!ACTIVE) begin : gen_idle
    logic unused_substituted;
    assign unused_substituted = ^substituted;
    assign substitute_request = '0;
    assign next_window = window;
  end else begin : gen_active
    for (genvar k = 0; k < 12; k++) begin : gen_word
      localparam int MADE_IN = BACKWARD ? 3 - k : k - 8;
      localparam int FAR = BACKWARD ? k + NK : k - NK;
      localparam int NEAR = BACKWARD ? k + NK - 1 : k - 1;
      // Some rounds leave a word that neither feeds a later word nor the next window
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] value;
      /* verilator lint_on UNUSEDSIGNAL */

      if (k >= BASE && k < BASE + 8) begin : gen_window
        assign value = window[255-32*(k-BASE)-:32];
      end else if (!slot_used(MADE_IN)) begin : gen_unused
        assign value = '0;
      end else if (MADE_IN == SLOT) begin : gen_substituted
        assign value = gen_word[FAR].value ^ substituted ^ ROUND_CONSTANT_WORD;
      end else begin : gen_linear
        assign value = gen_word[FAR].value ^ gen_word[NEAR].value;
      end
    end

    for (genvar k = 0; k < 8; k++) begin : gen_next
      assign next_window[255-32*k-:32] = gen_word[k+(BACKWARD?4-SHIFT : SHIFT)].value;
    end

    // The word to substitute comes before its slot in the chain, so it never depends on the
    // substitution itself.
    if (SLOT < 0) begin : gen_linear
      logic unused_substituted;
      assign unused_substituted = ^substituted;
      assign substitute_request = '0;
    end else begin : gen_substitute
      logic [31:0] source;
      assign source = gen_word[BACKWARD?(2-SLOT+NK) : (7+SLOT)].value;
      assign substitute_request = ROTATE ? {source[23:0], source[31:24]} : source;
    end
  end

endmodule
