// Extended Hamming SECDED decoder: corrects one bit, flags two
module arr_secded_dec #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned PARITY_W = arr_secded_pkg::parity_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PARITY_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_error,
    output logic              double_error
);

  localparam int unsigned HAMMING_W = DATA_W + PARITY_W;

  logic [HAMMING_W:1] hamming;
  logic [HAMMING_W:1] corrected;
  logic [PARITY_W-1:0] syndrome;
  logic overall;

  assign hamming = code[HAMMING_W-1:0];
  assign overall = ^code;

  always_comb begin
    syndrome = '0;
    for (int unsigned bit_index = 0; bit_index < PARITY_W; bit_index++) begin
      for (int unsigned position = 1; position <= HAMMING_W; position++) begin
        if (((position >> bit_index) & 1) != 0) begin
          syndrome[bit_index] ^= hamming[position];
        end
      end
    end
  end

  // Flip the addressed bit on a single error
  always_comb begin
    corrected = hamming;
    if (overall) begin
      for (int unsigned position = 1; position <= HAMMING_W; position++) begin
        if (syndrome == PARITY_W'(position)) begin
          corrected[position] = ~hamming[position];
        end
      end
    end
  end

  always_comb begin
    int unsigned data_index;
    data = '0;
    data_index = 0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[data_index] = corrected[position];
        data_index++;
      end
    end
  end

  assign single_error = overall;
  assign double_error = !overall && (syndrome != '0);

endmodule
