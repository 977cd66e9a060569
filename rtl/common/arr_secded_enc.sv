// Extended Hamming SECDED encoder
module arr_secded_enc #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned PARITY_W = arr_secded_pkg::parity_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PARITY_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int unsigned HAMMING_W = DATA_W + PARITY_W;

  logic [HAMMING_W:1] hamming;

  // Data into the non-power-of-two positions, then the parity bits
  always_comb begin
    int unsigned data_index;
    hamming = '0;
    data_index = 0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        hamming[position] = data[data_index];
        data_index++;
      end
    end
    for (int unsigned bit_index = 0; bit_index < PARITY_W; bit_index++) begin
      for (int unsigned position = 1; position <= HAMMING_W; position++) begin
        if (((position >> bit_index) & 1) != 0 && position != (1 << bit_index)) begin
          hamming[1<<bit_index] ^= hamming[position];
        end
      end
    end
  end

  assign code = {^hamming, hamming};

endmodule
