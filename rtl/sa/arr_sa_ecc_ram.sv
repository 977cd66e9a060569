// Two-port RAM with SECDED on every 64-bit chunk of the word
module arr_sa_ecc_ram #(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [DATA_W-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [DATA_W-1:0] read_data,
    output logic              single_error,
    output logic              double_error
);

  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CODE_W = arr_secded_pkg::code_bits(CHUNK_W);
  localparam int unsigned CHUNKS = (DATA_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK_W;

  logic [PADDED_W-1:0] write_padded;
  // Padding bits of the last chunk are stored as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] read_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHUNKS*CODE_W-1:0] write_code;
  logic [CHUNKS*CODE_W-1:0] read_code;
  logic [CHUNKS-1:0] chunk_single;
  logic [CHUNKS-1:0] chunk_double;

  assign write_padded = PADDED_W'(write_data);

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    arr_secded_enc #(
        .DATA_W(CHUNK_W)
    ) encoder (
        .data(write_padded[chunk*CHUNK_W+:CHUNK_W]),
        .code(write_code[chunk*CODE_W+:CODE_W])
    );

    arr_secded_dec #(
        .DATA_W(CHUNK_W)
    ) decoder (
        .code        (read_code[chunk*CODE_W+:CODE_W]),
        .data        (read_padded[chunk*CHUNK_W+:CHUNK_W]),
        .single_error(chunk_single[chunk]),
        .double_error(chunk_double[chunk])
    );
  end

  arr_ram_1r1w #(
      .WIDTH(CHUNKS * CODE_W),
      .DEPTH(DEPTH)
  ) ram (
      .clk         (clk),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_code),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_code)
  );

  assign read_data = read_padded[DATA_W-1:0];
  assign single_error = |chunk_single;
  assign double_error = |chunk_double;

endmodule
