// One AES round in two stages, encrypt or decrypt, with its key expansion step.
// Rounds are aligned to the end of the pipeline, so the last position is the final round of
// every key size and AES-128 and AES-192 blocks pass the first four or two positions unchanged.
// Stage A substitutes and shifts the state and expands the key window, stage B mixes and adds
// the round key.
module arr_aes_round #(
    parameter int unsigned POSITION = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  arr_aes_pkg::aes_stage_t in_stage,
    output logic                    out_valid,
    output arr_aes_pkg::aes_stage_t out_stage
);

  import arr_pkg::*;
  import arr_aes_pkg::*;

  localparam bit FINAL = (POSITION == ROUND_MAX);

  // Key expansion for each size and direction, sharing one SubWord
  logic [255:0] forward_window[3];
  logic [255:0] backward_window[3];
  logic [31:0] forward_request[3];
  logic [31:0] backward_request[3];
  logic [31:0] substitute_request;
  logic [31:0] substituted;
  logic [1:0] size_index_a;

  for (genvar size = 0; size < 3; size++) begin : gen_key_size
    arr_aes_key_step #(
        .NK      (4 + 2 * size),
        .ROUND   (int'(POSITION) - 4 + 2 * size),
        .BACKWARD(1'b0)
    ) forward_step (
        .window            (in_stage.window),
        .substitute_request(forward_request[size]),
        .substituted       (substituted),
        .next_window       (forward_window[size])
    );

    arr_aes_key_step #(
        .NK      (4 + 2 * size),
        .ROUND   (int'(POSITION) - 4 + 2 * size),
        .BACKWARD(1'b1)
    ) backward_step (
        .window            (in_stage.window),
        .substitute_request(backward_request[size]),
        .substituted       (substituted),
        .next_window       (backward_window[size])
    );
  end

  assign substitute_request = in_stage.decrypt ? backward_request[size_index_a] :
                                                 forward_request[size_index_a];
  assign substituted = sub_word(substitute_request);

  // Stage A
  logic round_active_a;
  logic [127:0] state_a;
  logic [255:0] window_a;

  always_comb begin
    unique case (in_stage.key_size)
      KEY_128: size_index_a = 2'd0;
      KEY_192: size_index_a = 2'd1;
      default: size_index_a = 2'd2;
    endcase
  end

  always_comb begin
    unique case (in_stage.key_size)
      KEY_128: round_active_a = (POSITION > 4);
      KEY_192: round_active_a = (POSITION > 2);
      default: round_active_a = 1'b1;
    endcase
    round_active_a = round_active_a && in_stage.cipher;

    state_a = in_stage.state;
    window_a = in_stage.window;
    if (round_active_a) begin
      state_a = substitute(
        in_stage.decrypt ? inv_shift_rows(
          in_stage.state
        ) : shift_rows(
          in_stage.state
        ),
        in_stage.decrypt
      );
      window_a = in_stage.decrypt ? backward_window[size_index_a] : forward_window[size_index_a];
    end
  end

  logic mid_valid;
  logic mid_active;
  aes_stage_t mid_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_active <= round_active_a;
      mid_stage <= in_stage;
      mid_stage.state <= state_a;
      mid_stage.window <= window_a;
    end
  end

  // Stage B
  logic [127:0] round_key_b;
  logic [127:0] state_b;

  // Decryption reuses the MixColumns network after a short prepare step
  logic [127:0] mix_input_b;
  logic [127:0] mixed_b;

  always_comb begin
    round_key_b = mid_stage.decrypt ? mid_stage.window[255:128] : mid_stage.window[127:0];
    mix_input_b = mid_stage.decrypt ? inv_mix_prepare(mid_stage.state ^ round_key_b) :
        mid_stage.state;
    mixed_b = mix_columns(mix_input_b) ^ (mid_stage.decrypt ? 128'h0 : round_key_b);
    if (!mid_active) begin
      state_b = mid_stage.state;
    end else if (FINAL) begin
      state_b = mid_stage.state ^ round_key_b;
    end else begin
      state_b = mixed_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= mid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_stage <= mid_stage;
      out_stage.state <= state_b;
    end
  end

endmodule
