// Extended Hamming SECDED encoder, code = {overall parity, check bits, data}
module arr_secded_enc #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned PARITY_W = arr_secded_pkg::parity_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PARITY_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  if (DATA_W > arr_secded_pkg::MAX_DATA_W) begin : gen_width_check
    $error("arr_secded_enc: DATA_W above MAX_DATA_W");
  end

  logic [PARITY_W-1:0] check;

  for (genvar bit_index = 0; bit_index < PARITY_W; bit_index++) begin : gen_check
    localparam logic [DATA_W-1:0] MASK = DATA_W'(arr_secded_pkg::check_mask(DATA_W, bit_index));
    assign check[bit_index] = ^(data & MASK);
  end

  assign code = {^{check, data}, check, data};

endmodule
