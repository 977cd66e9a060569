// One DMA stream: the per-ID routing of R beats, the read side (walker, read buffer and
// realigner) and the write side. Read bursts reserve their whole buffer space before
// they go to the AR arbiter, so R never waits. SG list fetches of both directions share
// the stream's ID with its read data.
module arr_dma_stream
  import arr_pkg::*;
  import arr_dma_pkg::*;
#(
    parameter int unsigned STREAM = 0,
    localparam bit READS = stream_reads(stream_e'(STREAM)),
    localparam bit WRITES = stream_writes(stream_e'(STREAM)),
    localparam bit SG_EN = stream_sg(stream_e'(STREAM)),
    localparam int unsigned CAP = stream_cap(stream_e'(STREAM)),
    localparam int unsigned RD_DEPTH = read_buffer_depth(stream_e'(STREAM))
) (
    input logic clk,
    // Bound checkers read rst_n in their disable and reset checks, a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Engine side
    input  logic         rd_cmd_valid,
    output logic         rd_cmd_ready,
    input  dma_cmd_t     rd_cmd,
    output logic         rd_data_valid,
    input  logic         rd_data_ready,
    output dma_rd_beat_t rd_data,
    input  logic         wr_cmd_valid,
    output logic         wr_cmd_ready,
    input  dma_cmd_t     wr_cmd,
    input  logic         wr_data_valid,
    output logic         wr_data_ready,
    input  dma_wr_beat_t wr_data,
    output logic         wr_resp_valid,
    input  logic         wr_resp_ready,
    output dma_wr_resp_t wr_resp,

    // AR arbiter
    output logic    ar_valid,
    output axi_ax_t ar,
    input  logic    ar_grant,

    // AW arbiter
    output logic        aw_valid,
    output write_kind_e aw_kind,
    output axi_ax_t     aw,
    input  logic        aw_grant,

    // Responses for this ID
    input logic   r_valid,
    input axi_r_t r,
    input logic   b_valid,
    input axi_b_t b,
    input logic   b_timeout,

    // Watchdog: the job whose R beats come next, and timed-out write jobs
    output logic [JOB_W-1:0] route_job,
    output logic             wr_timeout_valid,
    input  logic             wr_timeout_ready,
    output logic [JOB_W-1:0] wr_timeout_job,

    // Write buffer read port of the W engine
    input  logic      wbuf_read,
    output dma_wbuf_t wbuf_read_data,

    // Bus errors
    output logic     rd_err_valid,
    output dma_err_t rd_err,
    output logic     wr_err_valid,
    output dma_err_t wr_err,

    // Malformed or short SG lists
    output logic     rd_list_err_valid,
    output dma_err_t rd_list_err,
    output logic     wr_list_err_valid,
    output dma_err_t wr_list_err
);

  localparam int unsigned RD_PTR_W = $clog2(RD_DEPTH);
  localparam int unsigned RD_COUNT_W = $clog2(RD_DEPTH + 1);
  localparam int unsigned CAP_W = $clog2(CAP + 1);

  // FIFO counts and the input readies of FIFOs whose pushes are bounded by credits
  // are left open on purpose.
  /* verilator lint_off PINCONNECTEMPTY */

  // Ports open only once out of reset
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // AR requests of both directions, each with its R route
  logic rd_ar_push;
  logic rd_ar_push_ready;
  dma_burst_t rd_ar_burst;
  route_e rd_ar_route;
  logic wr_ar_push;
  logic wr_ar_push_ready;
  dma_burst_t wr_ar_burst;

  typedef struct packed {
    axi_ax_t    ax;
    dma_route_t route;
  } ar_request_t;

  ar_request_t rd_ar_in;
  ar_request_t wr_ar_in;
  ar_request_t rd_ar_head;
  ar_request_t wr_ar_head;
  logic rd_ar_head_valid;
  logic wr_ar_head_valid;
  logic rd_ar_pop;
  logic wr_ar_pop;
  logic prefer_write;
  logic pick_write;
  ar_request_t ar_selected;
  logic [CAP_W-1:0] rd_outstanding;

  function automatic ar_request_t make_ar(logic [ADDR_W-1:0] addr,
                                          logic [BURST_BEAT_W-1:0] beats_m1, logic [SEQ_W-1:0] seq,
                                          logic [JOB_W-1:0] job, route_e route);
    ar_request_t request;
    request.ax.id = AXI_ID_W'(STREAM);
    request.ax.addr = {addr[ADDR_W-1:BEAT_LANE_W], BEAT_LANE_W'(0)};
    request.ax.len = AXI_LEN_W'(beats_m1);
    request.ax.size = AXI_SIZE_32B;
    request.ax.burst = AXI_BURST_INCR;
    request.ax.cache = 4'b0011;
    request.ax.prot = 3'b000;
    request.route.route = route;
    request.route.seq = seq;
    request.route.job = job;
    request.route.addr = addr;
    return request;
  endfunction

  assign rd_ar_in = make_ar(
      rd_ar_burst.addr, rd_ar_burst.beats_m1, rd_ar_burst.seq, rd_ar_burst.job, rd_ar_route
  );
  assign wr_ar_in = make_ar(
      wr_ar_burst.addr, wr_ar_burst.beats_m1, wr_ar_burst.seq, wr_ar_burst.job, ROUTE_WR_SG
  );

  arr_fifo #(
      .T    (ar_request_t),
      .DEPTH(2)
  ) rd_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_ar_push),
      .in_ready (rd_ar_push_ready),
      .in_data  (rd_ar_in),
      .out_valid(rd_ar_head_valid),
      .out_ready(rd_ar_pop),
      .out_data (rd_ar_head),
      .count    ()
  );

  arr_fifo #(
      .T    (ar_request_t),
      .DEPTH(2)
  ) wr_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_ar_push),
      .in_ready (wr_ar_push_ready),
      .in_data  (wr_ar_in),
      .out_valid(wr_ar_head_valid),
      .out_ready(wr_ar_pop),
      .out_data (wr_ar_head),
      .count    ()
  );

  // Alternate between read data and write SG fetches
  assign pick_write = wr_ar_head_valid && (!rd_ar_head_valid || prefer_write);
  assign ar_selected = pick_write ? wr_ar_head : rd_ar_head;
  assign ar_valid = (rd_ar_head_valid || wr_ar_head_valid) && (rd_outstanding < CAP_W'(CAP));
  assign ar = ar_selected.ax;
  assign rd_ar_pop = ar_grant && !pick_write;
  assign wr_ar_pop = ar_grant && pick_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write <= 1'b0;
    end else if (ar_grant) begin
      prefer_write <= !pick_write;
    end
  end

  // R routing
  dma_route_t route_head;
  logic route_valid;
  logic route_pop;
  logic r_data_beat;
  logic rd_sg_beat;
  logic wr_sg_beat;
  logic r_error;
  logic r_error_reported;

  arr_fifo #(
      .T    (dma_route_t),
      .DEPTH(CAP)
  ) route_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_grant),
      .in_ready (),
      .in_data  (ar_selected.route),
      .out_valid(route_valid),
      .out_ready(route_pop),
      .out_data (route_head),
      .count    ()
  );

  logic unused_route_fields;

  assign unused_route_fields = ^{r.id, b.id, route_valid, rd_ar_burst.bytes, rd_ar_burst.phantom,
                                 rd_ar_burst.error, rd_ar_burst.cmd_last, rd_ar_burst.slot,
                                 wr_ar_burst.bytes, wr_ar_burst.phantom, wr_ar_burst.error,
                                 wr_ar_burst.cmd_last, wr_ar_burst.slot};
  assign route_pop = r_valid && r.last;
  assign route_job = route_head.job;
  assign r_error = r_valid && r.resp[1];
  assign r_data_beat = r_valid && route_head.route == ROUTE_DATA;
  assign rd_sg_beat = r_valid && route_head.route == ROUTE_RD_SG;
  assign wr_sg_beat = r_valid && route_head.route == ROUTE_WR_SG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
      r_error_reported <= 1'b0;
      rd_err_valid <= 1'b0;
      rd_err <= '0;
    end else begin
      if (ar_grant != route_pop) begin
        rd_outstanding <= ar_grant ? rd_outstanding + 1'b1 : rd_outstanding - 1'b1;
      end
      if (route_pop) begin
        r_error_reported <= 1'b0;
      end else if (r_error) begin
        r_error_reported <= 1'b1;
      end

      // First failing beat of each burst
      rd_err_valid <= r_error && !r_error_reported;
      if (r_error && !r_error_reported) begin
        rd_err.job  <= route_head.job;
        rd_err.addr <= route_head.addr;
      end
    end
  end

  // Read side
  if (READS) begin : gen_read
    dma_burst_t rd_gen_out;
    logic rd_gen_valid;
    logic rd_gen_ready;
    logic rd_sg_fetch_valid;
    dma_burst_t rd_sg_fetch;
    logic rd_cmd_head_valid;
    logic rd_cmd_head_ready;
    dma_cmd_t rd_cmd_head;
    logic rd_meta_push;
    logic rd_meta_push_ready;
    logic rd_meta_valid;
    logic rd_meta_ready;
    dma_burst_t rd_meta;
    logic [RD_COUNT_W-1:0] credit;
    logic [RD_COUNT_W-1:0] burst_beats;
    logic credit_ok;
    logic reserve;
    logic rd_cmd_ready_raw;

    arr_fifo #(
        .T    (dma_cmd_t),
        .DEPTH(2)
    ) rd_cmd_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_cmd_valid && active),
        .in_ready (rd_cmd_ready_raw),
        .in_data  (rd_cmd),
        .out_valid(rd_cmd_head_valid),
        .out_ready(rd_cmd_head_ready),
        .out_data (rd_cmd_head),
        .count    ()
    );

    assign rd_cmd_ready = rd_cmd_ready_raw && active;

    arr_dma_burst_gen #(
        .SG_EN(SG_EN),
        .WRITE(1'b0)
    ) rd_gen (
        .clk             (clk),
        .rst_n           (rst_n),
        .cmd_valid       (rd_cmd_head_valid),
        .cmd_ready       (rd_cmd_head_ready),
        .cmd             (rd_cmd_head),
        .sg_fetch_valid  (rd_sg_fetch_valid),
        .sg_fetch_ready  (rd_ar_push_ready),
        .sg_fetch        (rd_sg_fetch),
        .sg_beat_valid   (rd_sg_beat),
        .sg_beat_data    (r.data),
        .sg_beat_error   (r.resp[1]),
        .abort_valid     (r_data_beat && r.resp[1]),
        .abort_seq       (route_head.seq),
        .out_valid       (rd_gen_valid),
        .out_ready       (rd_gen_ready),
        .out             (rd_gen_out),
        .list_error_valid(rd_list_err_valid),
        .list_error      (rd_list_err)
    );

    // Reserve buffer space for every beat before the burst may be issued
    assign burst_beats = RD_COUNT_W'(rd_gen_out.beats_m1) + 1'b1;
    assign credit_ok   = (credit >= burst_beats);

    // List fetches go first, because a walk may be waiting for them
    always_comb begin
      rd_gen_ready = 1'b0;
      rd_ar_push = rd_sg_fetch_valid && rd_ar_push_ready;
      rd_meta_push = 1'b0;
      reserve = 1'b0;
      if (rd_gen_valid) begin
        if (rd_gen_out.phantom) begin
          rd_gen_ready = rd_meta_push_ready;
          rd_meta_push = rd_meta_push_ready;
        end else if (!rd_sg_fetch_valid) begin
          rd_gen_ready = rd_meta_push_ready && rd_ar_push_ready && credit_ok;
          rd_ar_push = rd_gen_ready;
          rd_meta_push = rd_gen_ready;
          reserve = rd_gen_ready;
        end
      end
    end

    assign rd_ar_burst = rd_sg_fetch_valid ? rd_sg_fetch : rd_gen_out;
    assign rd_ar_route = rd_sg_fetch_valid ? ROUTE_RD_SG : ROUTE_DATA;

    arr_fifo #(
        .T    (dma_burst_t),
        .DEPTH(CAP + 8)
    ) rd_meta_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_meta_push),
        .in_ready (rd_meta_push_ready),
        .in_data  (rd_gen_out),
        .out_valid(rd_meta_valid),
        .out_ready(rd_meta_ready),
        .out_data (rd_meta),
        .count    ()
    );

    // Read buffer
    logic [RD_PTR_W-1:0] write_ptr;
    logic [RD_PTR_W-1:0] read_ptr;
    logic [RD_COUNT_W-1:0] stored;
    logic ram_read;
    logic ram_read_pending;
    dma_rbuf_t ram_write_data;
    dma_rbuf_t ram_read_data;
    logic prefetch_valid;
    logic prefetch_ready;
    dma_rbuf_t prefetch_head;
    logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_count;

    assign ram_write_data.data = r.data;
    assign ram_write_data.error = r.resp[1];
    assign ram_read = (stored != '0)
        && (32'(prefetch_count) + 32'(ram_read_pending) < PREFETCH_DEPTH);

    arr_ram_1r1w #(
        .WIDTH($bits(dma_rbuf_t)),
        .DEPTH(RD_DEPTH)
    ) rd_buffer (
        .clk         (clk),
        .write_enable(r_data_beat),
        .write_addr  (write_ptr),
        .write_data  (ram_write_data),
        .read_enable (ram_read),
        .read_addr   (read_ptr),
        .read_data   (ram_read_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr <= '0;
        stored <= '0;
        credit <= RD_COUNT_W'(RD_DEPTH);
        ram_read_pending <= 1'b0;
      end else begin
        ram_read_pending <= ram_read;
        if (r_data_beat) begin
          write_ptr <= write_ptr + 1'b1;
        end
        if (ram_read) begin
          read_ptr <= read_ptr + 1'b1;
        end
        if (r_data_beat != ram_read) begin
          stored <= r_data_beat ? stored + 1'b1 : stored - 1'b1;
        end
        credit <= credit - (reserve ? burst_beats : '0) + RD_COUNT_W'(ram_read);
      end
    end

    arr_fifo #(
        .T    (dma_rbuf_t),
        .DEPTH(PREFETCH_DEPTH)
    ) prefetch_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ram_read_pending),
        .in_ready (),
        .in_data  (ram_read_data),
        .out_valid(prefetch_valid),
        .out_ready(prefetch_ready),
        .out_data (prefetch_head),
        .count    (prefetch_count)
    );

    arr_dma_rd_align rd_align (
        .clk       (clk),
        .rst_n     (rst_n),
        .meta_valid(rd_meta_valid),
        .meta_ready(rd_meta_ready),
        .meta      (rd_meta),
        .beat_valid(prefetch_valid),
        .beat_ready(prefetch_ready),
        .beat      (prefetch_head),
        .out_valid (rd_data_valid),
        .out_ready (rd_data_ready),
        .out       (rd_data)
    );
  end else begin : gen_no_read
    logic unused_read_ports;

    assign unused_read_ports = ^{rd_cmd_valid, rd_cmd, rd_data_ready, rd_ar_push_ready,
                                 r_data_beat, rd_sg_beat, route_head.seq};
    assign rd_cmd_ready = 1'b0;
    assign rd_list_err_valid = 1'b0;
    assign rd_list_err = '0;
    assign rd_data_valid = 1'b0;
    assign rd_data = '0;
    assign rd_ar_push = 1'b0;
    assign rd_ar_burst = '0;
    assign rd_ar_route = ROUTE_DATA;
  end

  // Write side
  if (WRITES) begin : gen_write
    logic wr_sg_fetch_valid;

    arr_dma_wr_side #(
        .STREAM(STREAM)
    ) wr_side (
        .clk           (clk),
        .rst_n         (rst_n),
        .active        (active),
        .wr_cmd_valid  (wr_cmd_valid),
        .wr_cmd_ready  (wr_cmd_ready),
        .wr_cmd        (wr_cmd),
        .wr_data_valid (wr_data_valid),
        .wr_data_ready (wr_data_ready),
        .wr_data       (wr_data),
        .wr_resp_valid (wr_resp_valid),
        .wr_resp_ready (wr_resp_ready),
        .wr_resp       (wr_resp),
        .sg_fetch_valid(wr_sg_fetch_valid),
        .sg_fetch_ready(wr_ar_push_ready),
        .sg_fetch      (wr_ar_burst),
        .sg_beat_valid (wr_sg_beat),
        .sg_beat_data  (r.data),
        .sg_beat_error (r.resp[1]),
        .aw_valid      (aw_valid),
        .aw_kind       (aw_kind),
        .aw            (aw),
        .aw_grant      (aw_grant),
        .b_valid       (b_valid),
        .b_error       (b.resp[1]),
        .b_timeout     (b_timeout),
        .timeout_valid (wr_timeout_valid),
        .timeout_ready (wr_timeout_ready),
        .timeout_job   (wr_timeout_job),
        .wbuf_read     (wbuf_read),
        .wbuf_read_data(wbuf_read_data),
        .wr_err_valid  (wr_err_valid),
        .wr_err        (wr_err),
        .list_err_valid(wr_list_err_valid),
        .list_err      (wr_list_err)
    );

    assign wr_ar_push = wr_sg_fetch_valid && wr_ar_push_ready;
  end else begin : gen_no_write
    logic unused_write_ports;

    assign unused_write_ports = ^{wr_cmd_valid, wr_cmd, wr_data_valid, wr_data, wr_resp_ready,
                                  aw_grant, b_valid, b, b_timeout, wbuf_read, wr_ar_push_ready,
                                  wr_sg_beat, wr_timeout_ready};
    assign wr_timeout_valid = 1'b0;
    assign wr_timeout_job = '0;
    assign wr_cmd_ready = 1'b0;
    assign wr_list_err_valid = 1'b0;
    assign wr_list_err = '0;
    assign wr_data_ready = 1'b0;
    assign wr_resp_valid = 1'b0;
    assign wr_resp = '0;
    assign wr_ar_push = 1'b0;
    assign wr_ar_burst = '0;
    assign aw_valid = 1'b0;
    assign aw_kind = WRITE_SKIP;
    assign aw = '0;
    assign wbuf_read_data = '0;
    assign wr_err_valid = 1'b0;
    assign wr_err = '0;
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
