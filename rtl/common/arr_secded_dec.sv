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

  if (DATA_W > arr_secded_pkg::MAX_DATA_W) begin : gen_width_check
    $error("arr_secded_dec: DATA_W above MAX_DATA_W");
  end

  logic [DATA_W-1:0] stored_data;
  logic [PARITY_W-1:0] stored_check;
  logic [PARITY_W-1:0] syndrome;
  logic [DATA_W-1:0] agree[PARITY_W];
  logic [DATA_W-1:0] flip;
  logic overall;

  assign stored_data = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+:PARITY_W];
  assign overall = ^code;

  // Each syndrome bit keeps the data bits whose position agrees with it in that bit
  for (genvar bit_index = 0; bit_index < PARITY_W; bit_index++) begin : gen_syndrome
    localparam logic [DATA_W-1:0] MASK = DATA_W'(arr_secded_pkg::check_mask(DATA_W, bit_index));
    assign syndrome[bit_index] = ^(stored_data & MASK) ^ stored_check[bit_index];
    assign agree[bit_index] = syndrome[bit_index] ? MASK : ~MASK;
  end

  // Flip the data bit the syndrome points at; a check-bit error needs no repair
  always_comb begin
    flip = {DATA_W{overall}};
    for (int bit_index = 0; bit_index < PARITY_W; bit_index++) begin
      flip &= agree[bit_index];
    end
  end

  assign data = stored_data ^ flip;
  assign single_error = overall;
  assign double_error = !overall && (syndrome != '0);

endmodule
