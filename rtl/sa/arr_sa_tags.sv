// SA tag RAMs, one per way, with SECDED, a scrub port and error injection
//
// The lookup reads all four ways of a set at once and the engine writes one way at a time,
// so the write is encoded once and steered to its way. A scrub reads one way in a cycle the
// lookup leaves free and decodes it a cycle later. A corrected word is written back in the
// next cycle without an engine write, and is dropped if the engine writes that entry first.
module arr_sa_tags
  import arr_pkg::*;
  import arr_sa_pkg::*;
#(
    parameter int unsigned DATA_W = 20
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     read_enable,
    input  logic        [  SA_SET_W-1:0]             read_set,
    output logic        [   SA_WAYS-1:0][DATA_W-1:0] read_data,
    output logic        [   SA_WAYS-1:0]             read_double,
    input  logic                                     write_valid,
    input  logic        [SA_ENTRY_W-1:0]             write_entry,
    input  logic        [    DATA_W-1:0]             write_data,
    output logic                                     scrub_ready,
    input  logic                                     scrub_valid,
    input  logic        [SA_ENTRY_W-1:0]             scrub_entry,
    output logic                                     scrub_result_valid,
    output logic                                     scrub_result_single,
    output logic                                     scrub_result_double,
    input  logic                                     inject_valid,
    input  ecc_inject_t                              inject,
    output logic                                     inject_applied
);

  localparam int unsigned CODE_W = arr_secded_pkg::code_bits(DATA_W);

  logic [DATA_W-1:0] encode_data;
  logic [CODE_W-1:0] encode_code;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] flip_mask;
  logic [SA_WAYS-1:0][CODE_W-1:0] read_code;
  logic [SA_WAYS-1:0] read_single;

  logic ram_read_enable;
  logic [SA_SET_W-1:0] ram_read_set;
  logic ram_write_enable;
  logic [SA_ENTRY_W-1:0] ram_write_entry;

  // Scrub and write-back
  logic scrub_read_q;
  logic [SA_ENTRY_W-1:0] scrub_entry_q;
  logic scrub_stale_q;
  logic [WAY_W-1:0] scrub_way;
  logic scrub_fresh;
  logic scrub_single;
  logic scrub_double;
  logic fix_valid_q;
  logic [SA_ENTRY_W-1:0] fix_entry_q;
  logic [DATA_W-1:0] fix_data_q;
  logic fix_write;
  logic fix_capture;

  // Injection
  logic armed_q;
  ecc_inject_t armed_flip_q;

  // Ports, the lookup and the engine first. The scrub steers the read address, because it
  // is known early and the lookup's read enable closes its decision loop.
  assign ram_read_enable = read_enable || scrub_valid;
  assign ram_read_set = scrub_valid ? scrub_entry[SA_ENTRY_W-1:WAY_W] : read_set;

  assign fix_write = fix_valid_q && !write_valid;
  assign ram_write_enable = write_valid || fix_write;
  assign ram_write_entry = write_valid ? write_entry : fix_entry_q;
  assign encode_data = write_valid ? write_data : fix_data_q;

  arr_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data(encode_data),
      .code(encode_code)
  );

  always_comb begin
    for (int code_bit = 0; code_bit < CODE_W; code_bit++) begin
      flip_mask[code_bit] = armed_q && write_valid &&
          ((armed_flip_q.first == ECC_BIT_W'(code_bit)) ||
           (armed_flip_q.second_valid && armed_flip_q.second == ECC_BIT_W'(code_bit)));
    end
  end

  assign write_code = encode_code ^ flip_mask;

  for (genvar way = 0; way < SA_WAYS; way++) begin : g_way
    arr_ram_1r1w #(
        .WIDTH(CODE_W),
        .DEPTH(SA_SETS)
    ) tag_ram (
        .clk         (clk),
        .write_enable(ram_write_enable && (ram_write_entry[WAY_W-1:0] == WAY_W'(way))),
        .write_addr  (ram_write_entry[SA_ENTRY_W-1:WAY_W]),
        .write_data  (write_code),
        .read_enable (ram_read_enable),
        .read_addr   (ram_read_set),
        .read_data   (read_code[way])
    );

    arr_secded_dec #(
        .DATA_W(DATA_W)
    ) decoder (
        .code        (read_code[way]),
        .data        (read_data[way]),
        .single_error(read_single[way]),
        .double_error(read_double[way])
    );
  end

  // Scrub result. A word the engine has rewritten since our read lost its error with the
  // old contents, so nothing is reported for it.
  assign scrub_way = scrub_entry_q[WAY_W-1:0];
  assign scrub_fresh = !scrub_stale_q && !(write_valid && write_entry == scrub_entry_q);
  assign scrub_single = scrub_fresh && read_single[scrub_way] && !read_double[scrub_way];
  assign scrub_double = scrub_fresh && read_double[scrub_way];
  assign fix_capture = scrub_read_q && scrub_single;
  assign scrub_ready = !fix_valid_q && !scrub_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= 1'b0;
      fix_valid_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      scrub_read_q <= scrub_valid && !read_enable;

      if (fix_capture) begin
        fix_valid_q <= 1'b1;
      end else if (fix_write || (write_valid && write_entry == fix_entry_q)) begin
        fix_valid_q <= 1'b0;
      end

      if (inject_valid) begin
        armed_q <= 1'b1;
      end else if (write_valid) begin
        armed_q <= 1'b0;
      end
    end
  end

  // A write in the read cycle is not seen by the read, so the word we got is stale
  always_ff @(posedge clk) begin
    if (scrub_valid && !read_enable) begin
      scrub_entry_q <= scrub_entry;
      scrub_stale_q <= write_valid && write_entry == scrub_entry;
    end
    if (fix_capture) begin
      fix_entry_q <= scrub_entry_q;
      fix_data_q  <= read_data[scrub_way];
    end
    if (inject_valid) begin
      armed_flip_q <= inject;
    end
  end

  assign inject_applied = armed_q && write_valid;

  assign scrub_result_valid = scrub_read_q;
  assign scrub_result_single = scrub_single;
  assign scrub_result_double = scrub_double;

endmodule
