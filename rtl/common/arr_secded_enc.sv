// Extended Hamming SECDED encoder, code = {overall parity, check bits, data}
module arr_secded_enc #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned PARITY_W = arr_secded_pkg::parity_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PARITY_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  logic [PARITY_W-1:0] check;

  for (genvar bit_index = 0; bit_index < PARITY_W; bit_index++) begin : gen_check
    logic [DATA_W-1:0] mask;
    for (genvar data_index = 0; data_index < DATA_W; data_index++) begin : gen_mask
      localparam int unsigned POSITION = arr_secded_pkg::data_position(data_index);
      assign mask[data_index] = POSITION[bit_index];
    end
    assign check[bit_index] = ^(data & mask);
  end

  assign code = {^{check, data}, check, data};

endmodule
