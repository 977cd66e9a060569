// ECC job loads: the curve constants and the random words, written into operand memory.
// A curve load walks the constant items of arr_pka_curve_pkg one word a cycle. A random
// load takes 128-bit words from the DRBG port and writes each as two memory words, the
// first into the blinding slot and the rest one after another into the nonce slot.
module arr_pka_ecc_load
  import arr_pkg::*;
  import arr_pka_pkg::*;
  import arr_pka_curve_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             curve_start,
    input  logic             curve_p384,
    output logic             curve_done,
    input  logic             random_start,
    input  logic       [2:0] random_count,
    output logic             random_done,
    output logic             random_fault,
    input  logic             rand_valid,
    output logic             rand_ready,
    input  rand_word_t       rand_word,
    input  logic       [2:0] slot_shift,
    output mem_write_t       mem_write
);

  localparam bank_t RANDOM_BANK = '{side: 1'b1, kind: KIND_MODULUS};
  localparam logic [SLOT_W-1:0] BLIND_SLOT = 4'd8;
  localparam logic [SLOT_W-1:0] NONCE_SLOT = 4'd9;
  localparam int unsigned ITEM_WORD_W = 3;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_CURVE,
    STATE_RANDOM
  } state_e;

  state_e state;
  logic p384;
  logic [CURVE_ITEM_W-1:0] item_index;
  logic [ITEM_WORD_W-1:0] item_word;
  logic [2:0] random_left;
  logic [2:0] random_index;
  logic random_half;

  // Constant items
  curve_item_t item;
  logic [ITEM_WORD_W-1:0] item_last_word;
  logic item_end;
  logic curve_end;

  assign item = curve_item(p384, item_index);
  assign item_last_word = item.last_word ? '0 : (p384 ? ITEM_WORD_W'(P384_WORDS - 1)
      : ITEM_WORD_W'(P256_WORDS - 1));
  assign item_end = (item_word == item_last_word);
  assign curve_end = item_end && (item_index == CURVE_ITEM_W'(CURVE_ITEMS - 1));

  // Random words; the high half is written second, as the word is taken
  logic random_take;

  assign rand_ready  = (state == STATE_RANDOM) && random_half;
  assign random_take = rand_valid && rand_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      item_index <= '0;
      item_word <= '0;
      random_left <= '0;
      random_index <= '0;
      random_half <= 1'b0;
      curve_done <= 1'b0;
      random_done <= 1'b0;
      random_fault <= 1'b0;
    end else begin
      curve_done  <= 1'b0;
      random_done <= 1'b0;
      case (state)
        STATE_IDLE: begin
          if (curve_start) begin
            state <= STATE_CURVE;
            item_index <= '0;
            item_word <= '0;
          end else if (random_start) begin
            state <= STATE_RANDOM;
            random_left <= random_count;
            random_index <= '0;
            random_half <= 1'b0;
          end
        end
        STATE_CURVE: begin
          item_word <= item_word + 1'b1;
          if (item_end) begin
            item_word  <= '0;
            item_index <= item_index + 1'b1;
          end
          if (curve_end) begin
            state <= STATE_IDLE;
            curve_done <= 1'b1;
          end
        end
        STATE_RANDOM: begin
          if (!random_half && rand_valid) begin
            random_half <= 1'b1;
          end
          if (random_take) begin
            random_half  <= 1'b0;
            random_index <= random_index + 1'b1;
            random_left  <= random_left - 1'b1;
            if (rand_word.fault || random_left == 3'd1) begin
              state <= STATE_IDLE;
              random_done <= 1'b1;
              random_fault <= rand_word.fault;
            end
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (curve_start && state == STATE_IDLE) begin
      p384 <= curve_p384;
    end
  end

  // Memory writes
  logic [BANK_ADDR_W-1:0] random_offset;

  always_comb begin
    if (random_index == '0) begin
      random_offset = (BANK_ADDR_W'(BLIND_SLOT) << slot_shift) + BANK_ADDR_W'(random_half);
    end else begin
      random_offset = (BANK_ADDR_W'(NONCE_SLOT) << slot_shift)
          + BANK_ADDR_W'({random_index - 1'b1, random_half});
    end
  end

  always_comb begin
    mem_write = '0;
    if (state == STATE_CURVE) begin
      mem_write.valid = 1'b1;
      mem_write.addr.bank = {item.bank.side, item.bank.kind};
      mem_write.addr.offset = (BANK_ADDR_W'(item.slot) << slot_shift)
          + (item.last_word ? ((BANK_ADDR_W'(1) << slot_shift) - 1'b1) : BANK_ADDR_W'(item_word));
      mem_write.data = item.value[item_word*WORD_W+:WORD_W];
    end
    if (state == STATE_RANDOM && rand_valid) begin
      mem_write.valid = 1'b1;
      mem_write.addr.bank = {RANDOM_BANK.side, RANDOM_BANK.kind};
      mem_write.addr.offset = random_offset;
      mem_write.data = random_half ? rand_word.data[2*WORD_W-1:WORD_W] : rand_word.data[WORD_W-1:0];
    end
  end

endmodule
