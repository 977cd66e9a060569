// Anti-replay window check and update for one inbound op, over the two check stages of dispatch.
// The first stage infers the ESN high word (RFC 4303 Appendix A) from the distance between the
// low word and the window top, looks up the packet's bit and builds the range mask of the bits
// that an advance would skip. The second stage only applies the registered masks, so the window
// update is a few gates per bit behind the accept decision and never shifts the bitmap.
module arr_esp_replay
  import arr_pkg::*;
  import arr_esp_pkg::*;
(
    input  logic              clk,
    input  logic              check_valid,
    input  logic              check_esn,
    input  logic       [63:0] check_top,
    input  sa_window_t        check_window,
    input  logic       [31:0] check_seq_lo,
    output logic              result_replayed,
    output logic       [31:0] result_seq_high,
    input  logic              result_accept,
    output logic       [63:0] result_top,
    output sa_window_t        result_window
);

  localparam int unsigned SPAN = REPLAY_WINDOW_BITS;

  // Stage one: position of the number against the top
  logic [32:0] difference;
  logic [31:0] distance;
  logic borrow;
  logic equal;
  logic in_reach;
  logic behind;
  logic ahead;
  logic too_old;
  logic overflow;
  logic [31:0] top_high;
  logic [31:0] seq_high;
  logic [WINDOW_INDEX_W-1:0] top_index;
  logic [WINDOW_INDEX_W-1:0] seq_index;
  logic [SPAN-1:0] upto_top;
  logic [SPAN-1:0] upto_seq;
  logic [SPAN-1:0] range_mask;

  assign difference = {1'b0, check_seq_lo} - {1'b0, check_top[31:0]};
  assign distance = difference[31:0];
  assign borrow = difference[32];
  assign equal = (distance == '0);
  assign in_reach = (&distance[31:WINDOW_INDEX_W]) && (distance[WINDOW_INDEX_W-1:0] != '0);
  assign top_high = check_top[63:32];
  assign top_index = check_top[WINDOW_INDEX_W-1:0];
  assign seq_index = check_seq_lo[WINDOW_INDEX_W-1:0];

  // With ESN the number lies in [top - 1023, top + 2^32 - 1024], so the wrapped distance alone
  // places it. Without ESN the low word is the whole number.
  always_comb begin
    if (check_esn) begin
      behind  = in_reach;
      too_old = 1'b0;
    end else begin
      behind  = borrow;
      too_old = borrow && !in_reach;
    end
    ahead = !behind && !equal;

    // High-word candidates
    if (!check_esn) begin
      seq_high = '0;
    end else if (behind) begin
      seq_high = borrow ? top_high : top_high - 32'd1;
    end else begin
      seq_high = borrow ? top_high + 32'd1 : top_high;
    end
    overflow = check_esn && ahead && borrow && (&top_high);
  end

  // Bits from top + 1 to the new top, circularly. Each upto mask holds the bits at and below
  // its index, made by a shift because a compare per bit costs Verilator a loop every cycle.
  assign upto_top   = {SPAN{1'b1}} >> (WINDOW_INDEX_W'(SPAN - 1) - top_index);
  assign upto_seq   = {SPAN{1'b1}} >> (WINDOW_INDEX_W'(SPAN - 1) - seq_index);
  assign range_mask = (top_index < seq_index) ? (upto_seq & ~upto_top) : (upto_seq | ~upto_top);

  // Stage two registers
  logic replayed_s2;
  logic too_old_s2;
  logic ahead_s2;
  logic clear_all_s2;
  logic [31:0] seq_high_s2;
  logic [31:0] seq_lo_s2;
  logic [63:0] top_s2;
  logic [SPAN-1:0] window_s2;
  logic [SPAN-1:0] range_s2;

  always_ff @(posedge clk) begin
    if (check_valid) begin
      replayed_s2 <= overflow || (!ahead && (too_old || check_window[seq_index]));
      too_old_s2 <= too_old;
      ahead_s2 <= ahead;
      clear_all_s2 <= ahead && (distance[31:WINDOW_INDEX_W] != '0);
      seq_high_s2 <= seq_high;
      seq_lo_s2 <= check_seq_lo;
      top_s2 <= check_top;
      window_s2 <= check_window;
      range_s2 <= range_mask;
    end
  end

  // Stage two: apply an accepted packet
  logic [SPAN-1:0] clear_mask;
  logic [SPAN-1:0] set_mask;

  assign result_replayed = replayed_s2;
  assign result_seq_high = seq_high_s2;

  always_comb begin
    clear_mask = '0;
    if (ahead_s2) begin
      clear_mask = clear_all_s2 ? '1 : range_s2;
    end
    // A number below the window is only accepted with anti-replay off, and its bit would stand
    // for a number inside the window, so it sets nothing
    set_mask = too_old_s2 ? '0 : SPAN'(1) << seq_lo_s2[WINDOW_INDEX_W-1:0];
    result_window = window_s2;
    result_top = top_s2;
    if (result_accept) begin
      result_window = (window_s2 & ~clear_mask) | set_mask;
      if (ahead_s2) begin
        result_top = {seq_high_s2, seq_lo_s2};
      end
    end
  end

endmodule
