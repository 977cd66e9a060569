// ChaCha20 keystream core: a ring of ten add-xor-rotate stages that holds up to ten blocks.
// A block enters at stage 0 when the slot coming round is empty and makes eight passes of
// two and a half rounds each, so step 10 * pass + stage of its 80 (four per round) runs there.
// Each stage has one fixed row pattern (even stages update a and d, odd stages c and b), and
// the pass number picks its rotation and, on a round's last step, the diagonal shuffle. The
// block leaves stage 9 after pass 7, its input words are added back and the 64 keystream
// bytes go out, so the ring gives one block per 8 cycles when full.
module arr_chacha_core (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            inject_valid,
    output logic                                                            inject_ready,
    input  arr_chacha_pkg::chacha_request_t                                 inject_request,
    input  arr_chacha_pkg::chacha_context_t                                 inject_context,
    output logic                            [arr_chacha_pkg::CONTEXT_W-1:0] exit_context_index,
    input  arr_chacha_pkg::chacha_context_t                                 exit_context,
    output logic                                                            out_valid,
    output logic                            [                        511:0] out_keystream
);

  import arr_chacha_pkg::*;

  function automatic logic [15:0][31:0] initial_state(input chacha_context_t keys,
                                                      input logic [31:0] counter);
    logic [15:0][31:0] state;
    state[3:0] = CHACHA_CONSTANTS;
    for (int index = 0; index < 8; index++) begin
      state[4+index] = word_le(keys.key[255-32*index-:32]);
    end
    state[12] = counter;
    for (int index = 0; index < 3; index++) begin
      state[13+index] = word_le(keys.nonce[95-32*index-:32]);
    end
    return state;
  endfunction

  logic stage_valid[RING_STAGES];
  chacha_slot_t stage_slot[RING_STAGES];
  logic entry_valid;
  chacha_slot_t entry_slot;
  logic exit_now;
  logic recirculate;
  logic inject;

  assign exit_now = stage_valid[RING_STAGES-1] &&
      (stage_slot[RING_STAGES-1].pass == PASS_W'(RING_PASSES - 1));
  assign recirculate = stage_valid[RING_STAGES-1] && !exit_now;
  assign inject_ready = !recirculate;
  assign inject = inject_valid && inject_ready;

  // Ring entry
  always_comb begin
    entry_valid = recirculate || inject;
    entry_slot  = stage_slot[RING_STAGES-1];
    if (recirculate) begin
      entry_slot.pass = stage_slot[RING_STAGES-1].pass + 1'b1;
    end else begin
      entry_slot.pass = '0;
      entry_slot.key_index = inject_request.key_index;
      entry_slot.counter = inject_request.counter;
      entry_slot.state = initial_state(inject_context, inject_request.counter);
    end
  end

  for (genvar stage = 0; stage < RING_STAGES; stage++) begin : gen_stage
    arr_chacha_step #(
        .STAGE(stage)
    ) step (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid ((stage == 0) ? entry_valid : stage_valid[(stage+RING_STAGES-1)%RING_STAGES]),
        .in_slot  ((stage == 0) ? entry_slot : stage_slot[(stage+RING_STAGES-1)%RING_STAGES]),
        .out_valid(stage_valid[stage]),
        .out_slot (stage_slot[stage])
    );
  end

  // Feed-forward and byte order
  logic [15:0][31:0] exit_input;
  logic [511:0] keystream_next;

  assign exit_context_index = stage_slot[RING_STAGES-1].key_index;
  assign exit_input = initial_state(exit_context, stage_slot[RING_STAGES-1].counter);

  always_comb begin
    for (int word = 0; word < 16; word++) begin
      keystream_next[511-32*word-:32] =
          word_le(stage_slot[RING_STAGES-1].state[word] + exit_input[word]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= exit_now;
    end
  end

  always_ff @(posedge clk) begin
    if (exit_now) begin
      out_keystream <= keystream_next;
    end
  end

endmodule
