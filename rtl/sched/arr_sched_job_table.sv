// Job table: the descriptor word written at allocation, the result word written at done
// and the reorder's link word written when the next job of the ring arrives, each in its
// own RAM with SECDED so that no write has to merge into another. Reads return corrected
// words one cycle after the request. After reset every RAM is filled with zero words, so
// the scrubber never reads an unwritten word.
module arr_sched_job_table
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 256
) (
    input  logic                    clk,
    input  logic                    rst_n,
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
    output logic                    read_result_error,
    input  logic                    link_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [JOB_W-1:0] link_write_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  job_link_t               link_write_data,
    input  logic                    link_read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [JOB_W-1:0] link_read_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output job_link_t               link_read_data,
    output logic                    link_read_error,

    output logic                             scrub_ready,
    input  logic                             scrub_valid,
    // Addresses past the table wrap
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [SCRUB_ADDR_W-1:0] scrub_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             scrub_result_valid,
    output scrub_result_t                    scrub_result,

    input  logic        inject_info_valid,
    input  logic        inject_result_valid,
    input  logic        inject_link_valid,
    input  ecc_inject_t inject,
    output logic        inject_applied
);

  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  // Reset fill
  logic init_done_q;
  logic [JOB_INDEX_W-1:0] init_index_q;
  logic init_info_write;
  logic init_result_write;
  logic init_link_write;

  // Scrub request
  logic scrub_held_q;
  logic [JOB_INDEX_W-1:0] scrub_job_q;
  logic scrub_issue;
  logic [JOB_INDEX_W-1:0] scrub_issued_job_q;
  logic info_scrub_ready;
  logic result_scrub_ready;
  logic info_scrub_valid;
  logic info_scrub_double;
  scrub_count_t info_scrub_count;
  scrub_count_t result_scrub_count;
  scrub_count_t link_scrub_count;
  logic link_scrub_ready;
  logic link_scrub_double;
  // The RAMs are issued together, so the descriptor word's valid stands for all three, and
  // the counts stand for the single-error flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_scrub_valid;
  logic link_scrub_valid;
  logic info_scrub_single;
  logic result_scrub_single;
  logic link_scrub_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic result_scrub_double;
  logic info_inject_applied;
  logic result_inject_applied;
  logic link_inject_applied;

  // RAM ports
  logic info_write_enable;
  logic [JOB_INDEX_W-1:0] info_write_addr;
  job_info_t info_write_data;
  logic result_write_enable;
  logic [JOB_INDEX_W-1:0] result_write_addr;
  job_result_t result_write_data;
  logic [JOB_INFO_W-1:0] info_data;
  logic [JOB_RESULT_W-1:0] result_data;
  logic link_write_enable;
  logic [JOB_INDEX_W-1:0] link_write_addr;
  job_link_t link_write_word;
  logic [JOB_LINK_W-1:0] link_data;
  // Reads correct single-bit errors on the way out, and the scrubber counts them
  /* verilator lint_off UNUSEDSIGNAL */
  logic info_single;
  logic result_single;
  logic link_single;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset fill, one slot per cycle, in cycles the owners leave free
  assign init_info_write   = !init_done_q && !alloc_valid;
  assign init_result_write = !init_done_q && !done_valid;
  assign init_link_write   = !init_done_q && !link_write_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q && !alloc_valid && !done_valid && !link_write_valid) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == JOB_INDEX_W'(NUM_JOBS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign info_write_enable = alloc_valid || init_info_write;
  assign info_write_addr = alloc_valid ? alloc_job[JOB_INDEX_W-1:0] : init_index_q;
  assign info_write_data = alloc_valid ? alloc_info : '0;
  assign result_write_enable = done_valid || init_result_write;
  assign result_write_addr = done_valid ? done_job[JOB_INDEX_W-1:0] : init_index_q;
  assign result_write_data = done_valid ? done_result : '0;
  assign link_write_enable = link_write_valid || init_link_write;
  assign link_write_addr = link_write_valid ? link_write_job[JOB_INDEX_W-1:0] : init_index_q;
  assign link_write_word = link_write_valid ? link_write_data : '0;

  // Scrub requests wait for a cycle without a retirement read or a link read
  assign scrub_ready = !scrub_held_q;
  assign scrub_issue = scrub_held_q && init_done_q && !read_valid && !link_read_valid &&
                       info_scrub_ready && result_scrub_ready && link_scrub_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_held_q <= 1'b0;
      scrub_result_valid <= 1'b0;
    end else begin
      if (scrub_valid && scrub_ready) begin
        scrub_held_q <= 1'b1;
      end else if (scrub_issue) begin
        scrub_held_q <= 1'b0;
      end
      scrub_result_valid <= info_scrub_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid && scrub_ready) begin
      scrub_job_q <= scrub_addr[JOB_INDEX_W-1:0];
    end
    if (scrub_issue) begin
      scrub_issued_job_q <= scrub_job_q;
    end
    if (info_scrub_valid) begin
      if (info_scrub_double) begin
        scrub_result.memory <= MEM_JOB_INFO;
      end else if (link_scrub_double) begin
        scrub_result.memory <= MEM_REORDER;
      end else begin
        scrub_result.memory <= MEM_JOB_RESULT;
      end
      scrub_result.addr <= SCRUB_ADDR_W'(scrub_issued_job_q);
      scrub_result.corrected <= info_scrub_count + result_scrub_count + link_scrub_count;
      scrub_result.uncorrectable <= info_scrub_double || result_scrub_double || link_scrub_double;
    end
  end

  // Descriptor word
  arr_ecc_ram_1r1w #(
      .DATA_W (JOB_INFO_W),
      .DEPTH  (NUM_JOBS),
      .CHUNK_W(JOB_INFO_W)
  ) info_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (info_write_enable),
      .write_addr         (info_write_addr),
      .write_data         (info_write_data),
      .read_enable        (read_valid),
      .read_addr          (read_job[JOB_INDEX_W-1:0]),
      .read_data          (info_data),
      .single_error       (info_single),
      .double_error       (read_info_error),
      .scrub_ready        (info_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_job_q),
      .scrub_result_valid (info_scrub_valid),
      .scrub_result_single(info_scrub_single),
      .scrub_result_double(info_scrub_double),
      .scrub_result_count (info_scrub_count),
      .inject_valid       (inject_info_valid),
      .inject             (inject),
      .inject_applied     (info_inject_applied)
  );

  assign read_info = job_info_t'(info_data);

  // Result word
  arr_ecc_ram_1r1w #(
      .DATA_W (JOB_RESULT_W),
      .DEPTH  (NUM_JOBS),
      .CHUNK_W(JOB_RESULT_W)
  ) result_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (result_write_enable),
      .write_addr         (result_write_addr),
      .write_data         (result_write_data),
      .read_enable        (read_valid),
      .read_addr          (read_job[JOB_INDEX_W-1:0]),
      .read_data          (result_data),
      .single_error       (result_single),
      .double_error       (read_result_error),
      .scrub_ready        (result_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_job_q),
      .scrub_result_valid (result_scrub_valid),
      .scrub_result_single(result_scrub_single),
      .scrub_result_double(result_scrub_double),
      .scrub_result_count (result_scrub_count),
      .inject_valid       (inject_result_valid),
      .inject             (inject),
      .inject_applied     (result_inject_applied)
  );

  assign read_result = job_result_t'(result_data);

  // Reorder link word
  arr_ecc_ram_1r1w #(
      .DATA_W (JOB_LINK_W),
      .DEPTH  (NUM_JOBS),
      .CHUNK_W(JOB_LINK_W)
  ) link_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (link_write_enable),
      .write_addr         (link_write_addr),
      .write_data         (link_write_word),
      .read_enable        (link_read_valid),
      .read_addr          (link_read_job[JOB_INDEX_W-1:0]),
      .read_data          (link_data),
      .single_error       (link_single),
      .double_error       (link_read_error),
      .scrub_ready        (link_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_job_q),
      .scrub_result_valid (link_scrub_valid),
      .scrub_result_single(link_scrub_single),
      .scrub_result_double(link_scrub_double),
      .scrub_result_count (link_scrub_count),
      .inject_valid       (inject_link_valid),
      .inject             (inject),
      .inject_applied     (link_inject_applied)
  );

  assign link_read_data = job_link_t'(link_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_applied <= 1'b0;
    end else begin
      inject_applied <= info_inject_applied || result_inject_applied || link_inject_applied;
    end
  end

endmodule
