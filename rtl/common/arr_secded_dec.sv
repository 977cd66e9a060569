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

  logic [DATA_W-1:0] stored_data;
  logic [PARITY_W-1:0] stored_check;
  logic [PARITY_W-1:0] syndrome;
  logic overall;

  assign stored_data = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+:PARITY_W];
  assign overall = ^code;

  for (genvar bit_index = 0; bit_index < PARITY_W; bit_index++) begin : gen_syndrome
    logic [DATA_W-1:0] mask;
    for (genvar data_index = 0; data_index < DATA_W; data_index++) begin : gen_mask
      localparam int unsigned POSITION = arr_secded_pkg::data_position(data_index);
      assign mask[data_index] = POSITION[bit_index];
    end
    assign syndrome[bit_index] = ^(stored_data & mask) ^ stored_check[bit_index];
  end

  // Flip the data bit the syndrome points at; a check-bit error needs no repair
  logic [2**PARITY_W-1:0] error_position;

  assign error_position = (2 ** PARITY_W)'(overall) << syndrome;

  for (genvar data_index = 0; data_index < DATA_W; data_index++) begin : gen_correct
    localparam int unsigned POSITION = arr_secded_pkg::data_position(data_index);
    assign data[data_index] = stored_data[data_index] ^ error_position[POSITION];
  end

  assign single_error = overall;
  assign double_error = !overall && (syndrome != '0);

endmodule
