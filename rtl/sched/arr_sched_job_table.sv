// Job table: the descriptor word written at allocation and the result word written at
// done, each in its own RAM with SECDED so that neither write has to merge into the
// other. Reads return both words, corrected, one cycle after the request.
module arr_sched_job_table
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 256
) (
    input  logic                    clk,
    // Slot numbers keep the package width, and a reduced build uses only their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    alloc_valid,
    input  logic        [JOB_W-1:0] alloc_job,
    input  job_info_t               alloc_info,
    input  logic                    done_valid,
    input  logic        [JOB_W-1:0] done_job,
    input  job_result_t             done_result,
    input  logic                    read_valid,
    input  logic        [JOB_W-1:0] read_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output job_info_t               read_info,
    output logic                    read_info_error,
    output job_result_t             read_result,
    output logic                    read_result_error
);

  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned INFO_CODE_W = arr_secded_pkg::code_bits(JOB_INFO_W);
  localparam int unsigned RESULT_CODE_W = arr_secded_pkg::code_bits(JOB_RESULT_W);

  logic [INFO_CODE_W-1:0] info_code_in;
  logic [INFO_CODE_W-1:0] info_code_out;
  logic [RESULT_CODE_W-1:0] result_code_in;
  logic [RESULT_CODE_W-1:0] result_code_out;
  logic [JOB_INFO_W-1:0] info_data;
  logic [JOB_RESULT_W-1:0] result_data;
  // A corrected word needs no action, because the slot rewrites it on its next use
  /* verilator lint_off UNUSEDSIGNAL */
  logic info_single;
  logic result_single;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor word
  arr_secded_enc #(
      .DATA_W(JOB_INFO_W)
  ) info_enc (
      .data(alloc_info),
      .code(info_code_in)
  );

  arr_ram_1r1w #(
      .WIDTH(INFO_CODE_W),
      .DEPTH(NUM_JOBS)
  ) info_ram (
      .clk         (clk),
      .write_enable(alloc_valid),
      .write_addr  (alloc_job[JOB_INDEX_W-1:0]),
      .write_data  (info_code_in),
      .read_enable (read_valid),
      .read_addr   (read_job[JOB_INDEX_W-1:0]),
      .read_data   (info_code_out)
  );

  arr_secded_dec #(
      .DATA_W(JOB_INFO_W)
  ) info_dec (
      .code        (info_code_out),
      .data        (info_data),
      .single_error(info_single),
      .double_error(read_info_error)
  );

  assign read_info = job_info_t'(info_data);

  // Result word
  arr_secded_enc #(
      .DATA_W(JOB_RESULT_W)
  ) result_enc (
      .data(done_result),
      .code(result_code_in)
  );

  arr_ram_1r1w #(
      .WIDTH(RESULT_CODE_W),
      .DEPTH(NUM_JOBS)
  ) result_ram (
      .clk         (clk),
      .write_enable(done_valid),
      .write_addr  (done_job[JOB_INDEX_W-1:0]),
      .write_data  (result_code_in),
      .read_enable (read_valid),
      .read_addr   (read_job[JOB_INDEX_W-1:0]),
      .read_data   (result_code_out)
  );

  arr_secded_dec #(
      .DATA_W(JOB_RESULT_W)
  ) result_dec (
      .code        (result_code_out),
      .data        (result_data),
      .single_error(result_single),
      .double_error(read_result_error)
  );

  assign read_result = job_result_t'(result_data);

endmodule
