// Two-port RAM with SECDED per chunk, a scrub port and error injection
//
// A scrub read uses the read port in a cycle the owner leaves free and decodes the word
// one cycle later. A corrected word is written back when the write port is next free,
// and the write-back is dropped if the owner writes the same word first, because that
// word is then newer than the one we corrected. An armed injection flips one or two code
// bits of the next owner write.
module arr_ecc_ram_1r1w
  import arr_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned CHUNK_W = 64,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    // Owners with bound checkers use their reset in disable iff, which Verilator counts as
    // a synchronous use of the net
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               write_enable,
    input  logic [INDEX_W-1:0] write_addr,
    input  logic [ DATA_W-1:0] write_data,
    input  logic               read_enable,
    input  logic [INDEX_W-1:0] read_addr,
    output logic [ DATA_W-1:0] read_data,
    output logic               single_error,
    output logic               double_error,

    output logic                       scrub_ready,
    input  logic                       scrub_valid,
    input  logic         [INDEX_W-1:0] scrub_addr,
    output logic                       scrub_result_valid,
    output logic                       scrub_result_single,
    output logic                       scrub_result_double,
    output scrub_count_t               scrub_result_count,

    input  logic        inject_valid,
    input  ecc_inject_t inject,
    output logic        inject_applied
);

  localparam int unsigned CODE_W = arr_secded_pkg::code_bits(CHUNK_W);
  localparam int unsigned CHUNKS = (DATA_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK_W;
  localparam int unsigned WORD_CODE_W = CHUNKS * CODE_W;

  logic [PADDED_W-1:0] encode_data;
  // Padding bits of the last chunk are stored as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] decode_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_CODE_W-1:0] write_code;
  logic [WORD_CODE_W-1:0] stored_code;
  logic [WORD_CODE_W-1:0] read_code;
  logic [WORD_CODE_W-1:0] flip_mask;
  logic [CHUNKS-1:0] chunk_single;
  logic [CHUNKS-1:0] chunk_double;

  logic ram_read_enable;
  logic [INDEX_W-1:0] ram_read_addr;
  logic ram_write_enable;
  logic [INDEX_W-1:0] ram_write_addr;

  // Scrub and write-back state
  logic scrub_read_q;
  logic [INDEX_W-1:0] scrub_addr_q;
  logic scrub_stale_q;
  logic fix_valid_q;
  logic [INDEX_W-1:0] fix_addr_q;
  logic [DATA_W-1:0] fix_data_q;
  logic fix_write;
  logic fix_capture;
  logic scrub_fresh;

  // Injection state
  logic armed_q;
  ecc_inject_t armed_flip_q;

  // Read port, the owner first
  assign ram_read_enable = read_enable || scrub_valid;
  assign ram_read_addr = read_enable ? read_addr : scrub_addr;

  // Write port, the owner first
  assign fix_write = fix_valid_q && !write_enable;
  assign ram_write_enable = write_enable || fix_write;
  assign ram_write_addr = write_enable ? write_addr : fix_addr_q;
  assign encode_data = PADDED_W'(write_enable ? write_data : fix_data_q);

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    arr_secded_enc #(
        .DATA_W(CHUNK_W)
    ) encoder (
        .data(encode_data[chunk*CHUNK_W+:CHUNK_W]),
        .code(stored_code[chunk*CODE_W+:CODE_W])
    );

    arr_secded_dec #(
        .DATA_W(CHUNK_W)
    ) decoder (
        .code        (read_code[chunk*CODE_W+:CODE_W]),
        .data        (decode_data[chunk*CHUNK_W+:CHUNK_W]),
        .single_error(chunk_single[chunk]),
        .double_error(chunk_double[chunk])
    );
  end

  // Injected flips. We decode the bit numbers with shifts rather than compare every code bit,
  // which Verilator would do on every cycle. A number past the word flips nothing either way.
  logic [WORD_CODE_W-1:0] first_flip;
  logic [WORD_CODE_W-1:0] second_flip;

  assign first_flip  = WORD_CODE_W'(1) << armed_flip_q.first;
  assign second_flip = armed_flip_q.second_valid ? (WORD_CODE_W'(1) << armed_flip_q.second) : '0;
  assign flip_mask   = (armed_q && write_enable) ? (first_flip | second_flip) : '0;

  assign write_code  = stored_code ^ flip_mask;

  arr_ram_1r1w #(
      .WIDTH(WORD_CODE_W),
      .DEPTH(DEPTH)
  ) ram (
      .clk         (clk),
      .write_enable(ram_write_enable),
      .write_addr  (ram_write_addr),
      .write_data  (write_code),
      .read_enable (ram_read_enable),
      .read_addr   (ram_read_addr),
      .read_data   (read_code)
  );

  assign read_data = decode_data[DATA_W-1:0];
  assign single_error = |chunk_single;
  assign double_error = |chunk_double;

  // Scrub read and write-back. A word the owner has rewritten since our read lost its
  // error with the old contents, so nothing is reported for it.
  assign scrub_ready = !fix_valid_q && !scrub_read_q;
  assign scrub_fresh = !scrub_stale_q && !(write_enable && write_addr == scrub_addr_q);
  assign fix_capture = scrub_read_q && scrub_fresh && single_error && !double_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= 1'b0;
      fix_valid_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      scrub_read_q <= scrub_valid && !read_enable;

      if (fix_capture) begin
        fix_valid_q <= 1'b1;
      end else if (fix_write || (write_enable && write_addr == fix_addr_q)) begin
        fix_valid_q <= 1'b0;
      end

      if (inject_valid) begin
        armed_q <= 1'b1;
      end else if (write_enable) begin
        armed_q <= 1'b0;
      end
    end
  end

  // A write in the read cycle is not seen by the read, so the word we got is stale
  always_ff @(posedge clk) begin
    if (scrub_valid && !read_enable) begin
      scrub_addr_q  <= scrub_addr;
      scrub_stale_q <= write_enable && write_addr == scrub_addr;
    end
    if (fix_capture) begin
      fix_addr_q <= scrub_addr_q;
      fix_data_q <= read_data;
    end
    if (inject_valid) begin
      armed_flip_q <= inject;
    end
  end

  assign inject_applied = armed_q && write_enable;

  assign scrub_result_valid = scrub_read_q;
  assign scrub_result_single = scrub_fresh && single_error && !double_error;
  assign scrub_result_double = scrub_fresh && double_error;

  // One corrected error per chunk
  always_comb begin
    scrub_result_count = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      scrub_result_count += SCRUB_COUNT_W'(chunk_single[chunk]);
    end
    if (!scrub_fresh || double_error) begin
      scrub_result_count = '0;
    end
  end

endmodule
