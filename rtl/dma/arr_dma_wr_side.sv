// Write side of one stream: walker, packer, write buffer and the AW and B bookkeeping.
// A burst goes to the AW arbiter only when all its beats are buffered. Bursts of a
// command that already got an error response are discarded instead, and the last
// burst of every command leaves an entry that turns into the command's response.
module arr_dma_wr_side
  import arr_pkg::*;
  import arr_dma_pkg::*;
#(
    parameter int unsigned STREAM = 0,
    localparam bit SG_EN = stream_sg(stream_e'(STREAM)),
    localparam int unsigned CAP = stream_cap(stream_e'(STREAM)),
    localparam int unsigned WR_DEPTH = write_buffer_depth(stream_e'(STREAM))
) (
    input logic clk,
    // Bound checkers read rst_n in their disable and reset checks, a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic active,

    // Engine side
    input  logic         wr_cmd_valid,
    output logic         wr_cmd_ready,
    input  dma_cmd_t     wr_cmd,
    input  logic         wr_data_valid,
    output logic         wr_data_ready,
    input  dma_wr_beat_t wr_data,
    output logic         wr_resp_valid,
    input  logic         wr_resp_ready,
    output dma_wr_resp_t wr_resp,

    // SG list fetch on the stream's read ID
    output logic                        sg_fetch_valid,
    input  logic                        sg_fetch_ready,
    output dma_burst_t                  sg_fetch,
    input  logic                        sg_beat_valid,
    input  logic       [AXI_DATA_W-1:0] sg_beat_data,
    input  logic                        sg_beat_error,

    // AW arbiter
    output logic        aw_valid,
    output write_kind_e aw_kind,
    output axi_ax_t     aw,
    input  logic        aw_grant,

    // B for this ID
    input logic b_valid,
    input logic b_error,
    input logic b_timeout,

    // Timed-out write jobs, each reported before its response leaves
    output logic             timeout_valid,
    input  logic             timeout_ready,
    output logic [JOB_W-1:0] timeout_job,

    // Write buffer read port of the W engine
    input  logic      wbuf_read,
    output dma_wbuf_t wbuf_read_data,

    output logic     wr_err_valid,
    output dma_err_t wr_err,
    output logic     list_err_valid,
    output dma_err_t list_err
);

  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);
  localparam int unsigned WR_COUNT_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned CAP_W = $clog2(CAP + 1);
  localparam int unsigned BEXP_DEPTH = CAP + RESP_DEPTH;

  // FIFO counts and the input readies of FIFOs whose pushes are bounded by credits
  // are left open on purpose.
  /* verilator lint_off PINCONNECTEMPTY */

  logic wr_cmd_head_valid;
  logic wr_cmd_head_ready;
  dma_cmd_t wr_cmd_head;
  logic wr_cmd_ready_raw;
  dma_burst_t wr_gen_out;
  logic wr_gen_valid;
  logic wr_gen_ready;
  logic wr_meta_push_ready;
  logic wr_meta_valid;
  logic wr_meta_ready;
  dma_burst_t wr_meta;
  logic pack_in_valid;
  logic pack_in_ready;
  dma_wr_beat_t pack_in;
  logic skid_free;

  arr_fifo #(
      .T    (dma_cmd_t),
      .DEPTH(2)
  ) wr_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_cmd_valid && active),
      .in_ready (wr_cmd_ready_raw),
      .in_data  (wr_cmd),
      .out_valid(wr_cmd_head_valid),
      .out_ready(wr_cmd_head_ready),
      .out_data (wr_cmd_head),
      .count    ()
  );

  assign wr_cmd_ready = wr_cmd_ready_raw && active;

  arr_dma_burst_gen #(
      .SG_EN(SG_EN),
      .WRITE(1'b1)
  ) wr_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (wr_cmd_head_valid),
      .cmd_ready       (wr_cmd_head_ready),
      .cmd             (wr_cmd_head),
      .sg_fetch_valid  (sg_fetch_valid),
      .sg_fetch_ready  (sg_fetch_ready),
      .sg_fetch        (sg_fetch),
      .sg_beat_valid   (sg_beat_valid),
      .sg_beat_data    (sg_beat_data),
      .sg_beat_error   (sg_beat_error),
      .abort_valid     (1'b0),
      .abort_seq       ('0),
      .out_valid       (wr_gen_valid),
      .out_ready       (wr_gen_ready),
      .out             (wr_gen_out),
      .list_error_valid(list_err_valid),
      .list_error      (list_err)
  );

  assign wr_gen_ready = wr_meta_push_ready;

  arr_fifo #(
      .T    (dma_burst_t),
      .DEPTH(4)
  ) wr_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_gen_valid),
      .in_ready (wr_meta_push_ready),
      .in_data  (wr_gen_out),
      .out_valid(wr_meta_valid),
      .out_ready(wr_meta_ready),
      .out_data (wr_meta),
      .count    ()
  );

  // Packer and write buffer
  logic [WR_PTR_W-1:0] write_ptr;
  logic [WR_PTR_W-1:0] read_ptr;
  logic [WR_COUNT_W-1:0] free;
  logic buffer_write;
  dma_wbuf_t buffer_data;
  logic done_valid;
  logic done_ready;
  dma_burst_t done;

  // The packer's input ready follows the burst byte counts, so it is kept off the engine's
  // ready port. Beats pass straight to the packer, and a beat that the packer does not take
  // waits in a skid register, with the engine's ready low until the packer has taken it.
  logic skid_valid;
  dma_wr_beat_t skid_beat;

  assign skid_free = !skid_valid;
  assign pack_in_valid = skid_valid || (wr_data_valid && active);
  assign pack_in = skid_valid ? skid_beat : wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      if (pack_in_ready) begin
        skid_valid <= 1'b0;
      end
    end else if (wr_data_valid && active && !pack_in_ready) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid && wr_data_valid && active && !pack_in_ready) begin
      skid_beat <= wr_data;
    end
  end

  arr_dma_wr_pack wr_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .meta_valid  (wr_meta_valid),
      .meta_ready  (wr_meta_ready),
      .meta        (wr_meta),
      .in_valid    (pack_in_valid),
      .in_ready    (pack_in_ready),
      .in          (pack_in),
      .buffer_space(free != '0),
      .buffer_write(buffer_write),
      .buffer_data (buffer_data),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done        (done)
  );

  assign wr_data_ready = skid_free && active;

  arr_ram_1r1w #(
      .WIDTH($bits(dma_wbuf_t)),
      .DEPTH(WR_DEPTH)
  ) wr_buffer (
      .clk         (clk),
      .write_enable(buffer_write),
      .write_addr  (write_ptr),
      .write_data  (buffer_data),
      .read_enable (wbuf_read),
      .read_addr   (read_ptr),
      .read_data   (wbuf_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      free <= WR_COUNT_W'(WR_DEPTH);
    end else begin
      if (buffer_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (wbuf_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (buffer_write != wbuf_read) begin
        free <= buffer_write ? free - 1'b1 : free + 1'b1;
      end
    end
  end

  // Bursts ready for AW
  logic ready_valid;
  dma_burst_t ready_head;
  logic aborted;
  logic abort_valid;
  logic [SEQ_W-1:0] abort_seq;
  logic [CAP_W-1:0] wr_outstanding;
  logic [$clog2(RESP_DEPTH+1)-1:0] resp_credit;
  logic bexp_push;
  logic bexp_push_ready;
  dma_bexp_t bexp_in;
  logic local_ok;

  arr_fifo #(
      .T    (dma_burst_t),
      .DEPTH(4)
  ) ready_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (done_ready),
      .in_data  (done),
      .out_valid(ready_valid),
      .out_ready(aw_grant),
      .out_data (ready_head),
      .count    ()
  );

  assign aborted = abort_valid && abort_seq == ready_head.seq;

  always_comb begin
    if (ready_head.phantom) begin
      aw_kind = WRITE_SKIP;
    end else if (aborted) begin
      aw_kind = WRITE_DISCARD;
    end else begin
      aw_kind = WRITE_ISSUE;
    end
  end

  assign local_ok = (!ready_head.cmd_last || resp_credit != '0)
      && (!bexp_push || bexp_push_ready)
      && (aw_kind != WRITE_ISSUE || wr_outstanding < CAP_W'(CAP));
  assign aw_valid = ready_valid && local_ok;
  assign aw.id = AXI_ID_W'(STREAM);
  assign aw.addr = {ready_head.addr[ADDR_W-1:BEAT_LANE_W], BEAT_LANE_W'(0)};
  assign aw.len = AXI_LEN_W'(ready_head.beats_m1);
  assign aw.size = AXI_SIZE_32B;
  assign aw.burst = AXI_BURST_INCR;
  assign aw.cache = 4'b0011;
  assign aw.prot = 3'b000;

  // Issued bursts expect a B, and a command's last burst always leaves an entry
  assign bexp_push = (aw_kind == WRITE_ISSUE) || ready_head.cmd_last;
  assign bexp_in.issued = (aw_kind == WRITE_ISSUE);
  assign bexp_in.error = ready_head.error || aborted;
  assign bexp_in.cmd_last = ready_head.cmd_last;
  assign bexp_in.seq = ready_head.seq;
  assign bexp_in.job = ready_head.job;
  assign bexp_in.slot = ready_head.slot;
  assign bexp_in.addr = ready_head.addr;

  logic bexp_valid;
  dma_bexp_t bexp_head;
  logic bexp_pop;
  logic bresp_valid;
  logic bresp_error;
  logic bresp_timeout;
  logic bresp_pop;
  logic error_accumulated;
  logic resp_push;
  logic resp_push_ready;
  dma_wr_resp_t resp_in;
  logic this_error;

  arr_fifo #(
      .T    (dma_bexp_t),
      .DEPTH(BEXP_DEPTH)
  ) bexp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_grant && bexp_push),
      .in_ready (bexp_push_ready),
      .in_data  (bexp_in),
      .out_valid(bexp_valid),
      .out_ready(bexp_pop),
      .out_data (bexp_head),
      .count    ()
  );

  arr_fifo #(
      .T    (logic [1:0]),
      .DEPTH(CAP)
  ) bresp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_valid),
      .in_ready (),
      .in_data  ({b_timeout, b_error}),
      .out_valid(bresp_valid),
      .out_ready(bresp_pop),
      .out_data ({bresp_timeout, bresp_error}),
      .count    ()
  );

  // A timed-out response waits until its job has been marked in the scheduler
  localparam logic [3:0] REPORT_WAIT = 4'd8;

  logic timeout_head;
  logic timeout_sent;
  logic [3:0] timeout_wait;

  assign timeout_head  = bexp_valid && bexp_head.issued && bresp_valid && bresp_timeout;
  assign timeout_valid = timeout_head && !timeout_sent;
  assign timeout_job   = bexp_head.job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_sent <= 1'b0;
      timeout_wait <= '0;
    end else begin
      if (bexp_pop) begin
        timeout_sent <= 1'b0;
      end else if (timeout_valid && timeout_ready) begin
        timeout_sent <= 1'b1;
        timeout_wait <= REPORT_WAIT;
      end else if (timeout_wait != '0) begin
        timeout_wait <= timeout_wait - 1'b1;
      end
    end
  end

  assign bexp_pop = bexp_valid && (!bexp_head.issued ||
      (bresp_valid && (!bresp_timeout || (timeout_sent && timeout_wait == '0))));
  assign bresp_pop = bexp_pop && bexp_head.issued;
  assign this_error = bexp_head.error || (bexp_head.issued && bresp_error);
  assign resp_push = bexp_pop && bexp_head.cmd_last;
  assign resp_in.job = bexp_head.job;
  assign resp_in.slot = bexp_head.slot;
  assign resp_in.error = error_accumulated || this_error;

  logic unused_resp_fields;

  assign unused_resp_fields = ^{resp_push_ready, ready_head.bytes};

  arr_fifo #(
      .T    (dma_wr_resp_t),
      .DEPTH(RESP_DEPTH)
  ) resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_push),
      .in_ready (resp_push_ready),
      .in_data  (resp_in),
      .out_valid(wr_resp_valid),
      .out_ready(wr_resp_ready),
      .out_data (wr_resp),
      .count    ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
      resp_credit <= ($clog2(RESP_DEPTH + 1))'(RESP_DEPTH);
      error_accumulated <= 1'b0;
      abort_valid <= 1'b0;
      abort_seq <= '0;
      wr_err_valid <= 1'b0;
      wr_err <= '0;
    end else begin
      if ((aw_grant && aw_kind == WRITE_ISSUE) != b_valid) begin
        wr_outstanding <= b_valid ? wr_outstanding - 1'b1 : wr_outstanding + 1'b1;
      end
      if ((aw_grant && ready_head.cmd_last) != (wr_resp_valid && wr_resp_ready)) begin
        resp_credit <= (wr_resp_valid && wr_resp_ready) ? resp_credit + 1'b1 : resp_credit - 1'b1;
      end
      if (bexp_pop) begin
        error_accumulated <= !bexp_head.cmd_last && (error_accumulated || this_error);
      end

      // Stop issuing a command once one of its bursts failed
      if (bresp_pop && bresp_error) begin
        abort_valid <= 1'b1;
        abort_seq   <= bexp_head.seq;
      end else if (aw_grant && !aborted) begin
        abort_valid <= 1'b0;
      end

      wr_err_valid <= bresp_pop && bresp_error;
      if (bresp_pop && bresp_error) begin
        wr_err.job  <= bexp_head.job;
        wr_err.addr <= bexp_head.addr;
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
