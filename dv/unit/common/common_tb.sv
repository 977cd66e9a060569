// Harness for the shared FIFO, SECDED and arbiter tests
module common_tb
  import arr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fifo_in_valid,
    output logic        fifo_in_ready,
    input  logic [31:0] fifo_in_data,
    output logic        fifo_out_valid,
    input  logic        fifo_out_ready,
    output logic [31:0] fifo_out_data,
    input  logic [63:0] secded_data,
    input  logic [71:0] secded_flip,
    output logic [63:0] secded_out,
    output logic        secded_single,
    output logic        secded_double,
    input  logic [ 4:0] arb_request,
    input  logic        arb_advance,
    output logic [ 4:0] arb_grant,
    input  logic        slice_in_valid,
    output logic        slice_in_ready,
    input  logic [31:0] slice_in_data,
    output logic        slice_out_valid,
    input  logic        slice_out_ready,
    output logic [31:0] slice_out_data
);

  logic [2:0] fifo_count;
  logic [71:0] secded_code;
  logic [2:0] arb_index;
  logic arb_valid;

  arr_fifo #(
      .T    (logic [31:0]),
      .DEPTH(5)
  ) fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  arr_secded_enc #(
      .DATA_W(64)
  ) encoder (
      .data(secded_data),
      .code(secded_code)
  );

  arr_secded_dec #(
      .DATA_W(64)
  ) decoder (
      .code        (secded_code ^ secded_flip),
      .data        (secded_out),
      .single_error(secded_single),
      .double_error(secded_double)
  );

  arr_rr_arb #(
      .N(5)
  ) arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (arb_advance),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  arr_reg_slice #(
      .T(logic [31:0])
  ) slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_ready),
      .out_data (slice_out_data)
  );

endmodule
