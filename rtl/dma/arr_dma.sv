// The one AXI4 manager of the block. Every stream has its own AXI ID, command queues,
// walkers and buffers, and round-robin arbiters pick one AR and one AW per cycle under
// per-stream caps that keep a slot free for every control stream. The AXI front end is
// reset only by rst_n, so a soft reset of the core leaves the manager port legal.
module arr_dma
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic clk,
    // Bound checkers read rst_n in their disable and reset checks, a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic core_rst_n,
    // Comes a cycle before core_rst_n falls for a soft reset
    input logic host_core_reset,

    // Engine streams
    input  logic         [NUM_STREAMS-1:0] rd_cmd_valid,
    output logic         [NUM_STREAMS-1:0] rd_cmd_ready,
    input  dma_cmd_t     [NUM_STREAMS-1:0] rd_cmd,
    output logic         [NUM_STREAMS-1:0] rd_data_valid,
    input  logic         [NUM_STREAMS-1:0] rd_data_ready,
    output dma_rd_beat_t [NUM_STREAMS-1:0] rd_data,
    input  logic         [NUM_STREAMS-1:0] wr_cmd_valid,
    output logic         [NUM_STREAMS-1:0] wr_cmd_ready,
    input  dma_cmd_t     [NUM_STREAMS-1:0] wr_cmd,
    input  logic         [NUM_STREAMS-1:0] wr_data_valid,
    output logic         [NUM_STREAMS-1:0] wr_data_ready,
    input  dma_wr_beat_t [NUM_STREAMS-1:0] wr_data,
    output logic         [NUM_STREAMS-1:0] wr_resp_valid,
    input  logic         [NUM_STREAMS-1:0] wr_resp_ready,
    output dma_wr_resp_t [NUM_STREAMS-1:0] wr_resp,

    // Manager port
    output logic    m_aw_valid,
    input  logic    m_aw_ready,
    output axi_ax_t m_aw,
    output logic    m_w_valid,
    input  logic    m_w_ready,
    output axi_w_t  m_w,
    input  logic    m_b_valid,
    output logic    m_b_ready,
    input  axi_b_t  m_b,
    output logic    m_ar_valid,
    input  logic    m_ar_ready,
    output axi_ax_t m_ar,
    input  logic    m_r_valid,
    output logic    m_r_ready,
    input  axi_r_t  m_r,

    // Watchdog
    input  logic                    err_dma_wdog_tick,
    input  logic [WDOG_LIMIT_W-1:0] err_dma_wdog_limit,
    output logic                    dma_err_timeout_valid,
    output logic [       JOB_W-1:0] dma_err_timeout_job,

    // Host
    output logic       dma_host_idle,
    output logic       dma_host_err_valid,
    output err_event_t dma_host_err
);

  localparam int unsigned INDEX_W = $clog2(NUM_STREAMS);
  localparam int unsigned ERR_KINDS = 4;
  localparam int unsigned ERR_SOURCES = ERR_KINDS * NUM_STREAMS;

  // The core follows either reset. Both inputs leave reset synchronizers, so the AND
  // adds no glitch on deassertion.
  logic core_reset_n;

  assign core_reset_n = rst_n && core_rst_n;

  // Front end
  logic ar_in_valid;
  logic ar_in_ready;
  axi_ax_t ar_in;
  logic aw_in_valid;
  logic aw_in_ready;
  axi_ax_t aw_in;
  logic worder_valid;
  logic worder_ready;
  dma_worder_t worder;
  logic [NUM_STREAMS-1:0] wbuf_read;
  dma_wbuf_t [NUM_STREAMS-1:0] wbuf_read_data;
  logic axi_r_valid;
  axi_r_t axi_r;
  logic axi_b_valid;
  axi_b_t axi_b;
  logic r_stall;
  logic b_stall;

  arr_dma_axi axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_rst_n     (core_rst_n),
      .host_core_reset(host_core_reset),
      .ar_in_valid    (ar_in_valid),
      .ar_in_ready    (ar_in_ready),
      .ar_in          (ar_in),
      .aw_in_valid    (aw_in_valid),
      .aw_in_ready    (aw_in_ready),
      .aw_in          (aw_in),
      .worder_valid   (worder_valid),
      .worder_ready   (worder_ready),
      .worder         (worder),
      .wbuf_read      (wbuf_read),
      .wbuf_read_data (wbuf_read_data),
      .r_out_valid    (axi_r_valid),
      .r_out          (axi_r),
      .b_out_valid    (axi_b_valid),
      .b_out          (axi_b),
      .r_stall        (r_stall),
      .b_stall        (b_stall),
      .m_aw_valid     (m_aw_valid),
      .m_aw_ready     (m_aw_ready),
      .m_aw           (m_aw),
      .m_w_valid      (m_w_valid),
      .m_w_ready      (m_w_ready),
      .m_w            (m_w),
      .m_b_valid      (m_b_valid),
      .m_b_ready      (m_b_ready),
      .m_b            (m_b),
      .m_ar_valid     (m_ar_valid),
      .m_ar_ready     (m_ar_ready),
      .m_ar           (m_ar),
      .m_r_valid      (m_r_valid),
      .m_r_ready      (m_r_ready),
      .m_r            (m_r),
      .host_idle      (dma_host_idle)
  );

  // Watchdog between the front end and the streams
  logic r_valid;
  axi_r_t r;
  logic b_valid;
  axi_b_t b;
  logic b_timeout;
  logic [NUM_STREAMS-1:0] ar_block;
  logic [NUM_STREAMS-1:0] aw_block;
  logic [NUM_STREAMS-1:0][JOB_W-1:0] route_job;
  logic rd_timeout_valid;
  logic rd_timeout_ready;
  logic [JOB_W-1:0] rd_timeout_job;
  logic [STREAM_W-1:0] rd_timeout_stream;
  logic [NUM_STREAMS-1:0] wr_timeout_valid;
  logic [NUM_STREAMS-1:0] wr_timeout_ready;
  logic [NUM_STREAMS-1:0][JOB_W-1:0] wr_timeout_job;

  // Streams
  logic [NUM_STREAMS-1:0] ar_valid;
  axi_ax_t [NUM_STREAMS-1:0] ar;
  logic [NUM_STREAMS-1:0] ar_grant;
  logic [NUM_STREAMS-1:0] aw_valid;
  write_kind_e [NUM_STREAMS-1:0] aw_kind;
  axi_ax_t [NUM_STREAMS-1:0] aw;
  logic [NUM_STREAMS-1:0] aw_grant;
  logic [NUM_STREAMS-1:0] rd_err_valid;
  dma_err_t [NUM_STREAMS-1:0] rd_err;
  logic [NUM_STREAMS-1:0] wr_err_valid;
  dma_err_t [NUM_STREAMS-1:0] wr_err;
  logic [NUM_STREAMS-1:0] rd_list_err_valid;
  dma_err_t [NUM_STREAMS-1:0] rd_list_err;
  logic [NUM_STREAMS-1:0] wr_list_err_valid;
  dma_err_t [NUM_STREAMS-1:0] wr_list_err;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_stream
    arr_dma_stream #(
        .STREAM(stream)
    ) stream_unit (
        .clk              (clk),
        .rst_n            (core_reset_n),
        .rd_cmd_valid     (rd_cmd_valid[stream]),
        .rd_cmd_ready     (rd_cmd_ready[stream]),
        .rd_cmd           (rd_cmd[stream]),
        .rd_data_valid    (rd_data_valid[stream]),
        .rd_data_ready    (rd_data_ready[stream]),
        .rd_data          (rd_data[stream]),
        .wr_cmd_valid     (wr_cmd_valid[stream]),
        .wr_cmd_ready     (wr_cmd_ready[stream]),
        .wr_cmd           (wr_cmd[stream]),
        .wr_data_valid    (wr_data_valid[stream]),
        .wr_data_ready    (wr_data_ready[stream]),
        .wr_data          (wr_data[stream]),
        .wr_resp_valid    (wr_resp_valid[stream]),
        .wr_resp_ready    (wr_resp_ready[stream]),
        .wr_resp          (wr_resp[stream]),
        .ar_valid         (ar_valid[stream]),
        .ar               (ar[stream]),
        .ar_grant         (ar_grant[stream]),
        .aw_valid         (aw_valid[stream]),
        .aw_kind          (aw_kind[stream]),
        .aw               (aw[stream]),
        .aw_grant         (aw_grant[stream]),
        .r_valid          (r_valid && r.id == AXI_ID_W'(stream)),
        .r                (r),
        .b_valid          (b_valid && b.id == AXI_ID_W'(stream)),
        .b                (b),
        .b_timeout        (b_timeout),
        .route_job        (route_job[stream]),
        .wr_timeout_valid (wr_timeout_valid[stream]),
        .wr_timeout_ready (wr_timeout_ready[stream]),
        .wr_timeout_job   (wr_timeout_job[stream]),
        .wbuf_read        (wbuf_read[stream]),
        .wbuf_read_data   (wbuf_read_data[stream]),
        .rd_err_valid     (rd_err_valid[stream]),
        .rd_err           (rd_err[stream]),
        .wr_err_valid     (wr_err_valid[stream]),
        .wr_err           (wr_err[stream]),
        .rd_list_err_valid(rd_list_err_valid[stream]),
        .rd_list_err      (rd_list_err[stream]),
        .wr_list_err_valid(wr_list_err_valid[stream]),
        .wr_list_err      (wr_list_err[stream])
    );
  end

  // Bulk streams share what the control streams leave
  logic [NUM_STREAMS-1:0] bulk;
  logic [OUTSTANDING_W-1:0] rd_pool_count;
  logic [OUTSTANDING_W-1:0] wr_bulk_count;
  logic rd_bulk_ok;
  logic wr_bulk_ok;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      bulk[stream] = stream_bulk(stream_e'(stream));
    end
  end

  // DESC, HDR and SA own CONTROL_CAP reads each, and their reads past those count against
  // the bulk share. SA and MARK bursts past the CONTROL_CAP writes they share do the same.
  localparam int unsigned OWN_READ_STREAMS = 3;

  // The read counts below are indexed by stream number
  if (STREAM_DESC != 0 || STREAM_HDR != 1 || STREAM_SA != 2) begin : gen_own_read_order
    $error("DESC, HDR and SA must be streams 0 to 2");
  end

  logic [OWN_READ_STREAMS-1:0][OUTSTANDING_W-1:0] rd_own_count;
  logic [OUTSTANDING_W-1:0] wr_sa_count;
  logic [OUTSTANDING_W-1:0] wr_sa_borrowed;
  logic [NUM_STREAMS-1:0] rd_pooled;
  logic [NUM_STREAMS-1:0] wr_pooled;

  // Every read that holds a slot of the bulk share is counted in one register, so the AR
  // request compares a flop with a constant and gets no adder for the borrowed reads
  assign wr_sa_borrowed = (wr_sa_count > OUTSTANDING_W'(CONTROL_CAP)) ?
      wr_sa_count - OUTSTANDING_W'(CONTROL_CAP) : '0;
  assign rd_bulk_ok = rd_pool_count < OUTSTANDING_W'(READ_BULK_LIMIT);
  assign wr_bulk_ok = wr_bulk_count + wr_sa_borrowed < OUTSTANDING_W'(WRITE_BULK_LIMIT);

  always_comb begin
    rd_pooled = bulk;
    wr_pooled = bulk;
    for (int stream = 0; stream < OWN_READ_STREAMS; stream++) begin
      rd_pooled[stream] = (rd_own_count[stream] >= OUTSTANDING_W'(CONTROL_CAP));
    end
    wr_pooled[STREAM_SA]   = (wr_sa_count >= OUTSTANDING_W'(CONTROL_CAP));
    wr_pooled[STREAM_MARK] = (wr_sa_count >= OUTSTANDING_W'(CONTROL_CAP));
  end

  // AR arbitration
  logic [NUM_STREAMS-1:0] ar_request;
  logic [NUM_STREAMS-1:0] ar_winner;
  logic [INDEX_W-1:0] ar_index;
  logic ar_any;
  logic [NUM_STREAMS-1:0] rd_returned;
  logic [NUM_STREAMS-1:0] rd_freed;
  logic rd_pool_issue;
  logic rd_pool_done;

  assign ar_request = ar_valid & ~ar_block & ~(rd_pooled &{NUM_STREAMS{!rd_bulk_ok}});

  arr_rr_arb #(
      .N(NUM_STREAMS)
  ) ar_arb (
      .clk        (clk),
      .rst_n      (core_reset_n),
      .request    (ar_request),
      .advance    (ar_in_ready),
      .grant      (ar_winner),
      .grant_index(ar_index),
      .grant_valid(ar_any)
  );

  assign ar_in_valid = ar_any;
  assign ar_in = ar[ar_index];
  assign ar_grant = ar_winner & {NUM_STREAMS{ar_in_ready}};
  assign rd_returned = (axi_r_valid && axi_r.last) ? NUM_STREAMS'(1) << axi_r.id : '0;

  // A returned DESC, HDR or SA read frees a bulk slot while its stream holds more than its
  // own reads, counting a read of the stream granted in the same cycle
  function automatic logic past_own(logic [OUTSTANDING_W-1:0] count, logic granted);
    return count > OUTSTANDING_W'(CONTROL_CAP) || (count == OUTSTANDING_W'(CONTROL_CAP) && granted);
  endfunction

  always_comb begin
    rd_freed = bulk;
    for (int stream = 0; stream < OWN_READ_STREAMS; stream++) begin
      rd_freed[stream] = past_own(rd_own_count[stream], ar_grant[stream]);
    end
  end

  assign rd_pool_issue = |(ar_grant & rd_pooled);
  assign rd_pool_done  = |(rd_returned & rd_freed);

  // AW arbitration
  logic [NUM_STREAMS-1:0] aw_request;
  logic [NUM_STREAMS-1:0] aw_winner;
  logic [INDEX_W-1:0] aw_index;
  logic aw_any;
  logic aw_path_ready;
  logic wr_bulk_issue;
  logic wr_bulk_done;
  logic wr_sa_issue;
  logic wr_sa_done;

  assign aw_path_ready = aw_in_ready && worder_ready;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      unique case (aw_kind[stream])
        WRITE_ISSUE:
        aw_request[stream] = aw_valid[stream] && aw_path_ready && !aw_block[stream] &&
            (!wr_pooled[stream] || wr_bulk_ok);
        WRITE_DISCARD: aw_request[stream] = aw_valid[stream] && worder_ready;
        default: aw_request[stream] = aw_valid[stream];
      endcase
    end
  end

  arr_rr_arb #(
      .N(NUM_STREAMS)
  ) aw_arb (
      .clk        (clk),
      .rst_n      (core_reset_n),
      .request    (aw_request),
      .advance    (1'b1),
      .grant      (aw_winner),
      .grant_index(aw_index),
      .grant_valid(aw_any)
  );

  assign aw_grant = aw_winner;
  assign aw_in_valid = aw_any && aw_kind[aw_index] == WRITE_ISSUE;
  assign aw_in = aw[aw_index];
  assign worder_valid = aw_any && aw_kind[aw_index] != WRITE_SKIP;
  assign worder.stream = STREAM_W'(aw_index);
  assign worder.beats_m1 = BURST_BEAT_W'(aw[aw_index].len);
  assign worder.discard = (aw_kind[aw_index] == WRITE_DISCARD);
  assign wr_bulk_issue = aw_in_valid && bulk[aw_index];
  assign wr_bulk_done = axi_b_valid && bulk[axi_b.id];
  assign wr_sa_issue = aw_in_valid &&
      (aw_index == INDEX_W'(STREAM_SA) || aw_index == INDEX_W'(STREAM_MARK));
  assign wr_sa_done = axi_b_valid &&
      (axi_b.id == AXI_ID_W'(STREAM_SA) || axi_b.id == AXI_ID_W'(STREAM_MARK));

  // Response watchdog
  arr_dma_watchdog watchdog (
      .clk              (clk),
      .rst_n            (core_reset_n),
      .tick             (err_dma_wdog_tick),
      .limit            (err_dma_wdog_limit),
      .ar_issue         (ar_in_valid && ar_in_ready),
      .ar_issue_stream  (STREAM_W'(ar_index)),
      .ar_issue_beats_m1(BURST_BEAT_W'(ar_in.len)),
      .aw_issue         (aw_in_valid && aw_in_ready),
      .aw_issue_stream  (STREAM_W'(aw_index)),
      .ar_block         (ar_block),
      .aw_block         (aw_block),
      .r_in_valid       (axi_r_valid),
      .r_in             (axi_r),
      .b_in_valid       (axi_b_valid),
      .b_in             (axi_b),
      .r_stall          (r_stall),
      .b_stall          (b_stall),
      .r_out_valid      (r_valid),
      .r_out            (r),
      .b_out_valid      (b_valid),
      .b_out            (b),
      .b_out_timeout    (b_timeout),
      .route_job        (route_job),
      .timeout_valid    (rd_timeout_valid),
      .timeout_ready    (rd_timeout_ready),
      .timeout_job      (rd_timeout_job),
      .timeout_stream   (rd_timeout_stream)
  );

  always_ff @(posedge clk or negedge core_reset_n) begin
    if (!core_reset_n) begin
      rd_pool_count <= '0;
      wr_bulk_count <= '0;
      rd_own_count  <= '0;
      wr_sa_count   <= '0;
    end else begin
      for (int stream = 0; stream < OWN_READ_STREAMS; stream++) begin
        if (ar_grant[stream] != rd_returned[stream]) begin
          rd_own_count[stream] <= rd_returned[stream] ? rd_own_count[stream] - 1'b1 :
              rd_own_count[stream] + 1'b1;
        end
      end
      if (wr_sa_issue != wr_sa_done) begin
        wr_sa_count <= wr_sa_done ? wr_sa_count - 1'b1 : wr_sa_count + 1'b1;
      end
      if (rd_pool_issue != rd_pool_done) begin
        rd_pool_count <= rd_pool_done ? rd_pool_count - 1'b1 : rd_pool_count + 1'b1;
      end
      if (wr_bulk_issue != wr_bulk_done) begin
        wr_bulk_count <= wr_bulk_done ? wr_bulk_count - 1'b1 : wr_bulk_count + 1'b1;
      end
    end
  end

  // Timed-out jobs go to the error manager, one per cycle. The descriptor, completion,
  // message and SA streams carry no job of their own, so theirs count as bus errors.
  localparam logic [NUM_STREAMS-1:0] TIMEOUT_REPORTED = NUM_STREAMS'(1) << STREAM_HDR |
      NUM_STREAMS'(1) << STREAM_LANE0 | NUM_STREAMS'(1) << STREAM_LANE1 |
      NUM_STREAMS'(1) << STREAM_LANE2 | NUM_STREAMS'(1) << STREAM_LANE3 |
      NUM_STREAMS'(1) << STREAM_PKA | NUM_STREAMS'(1) << STREAM_DRBG;

  logic [NUM_STREAMS:0] timeout_request;
  logic [NUM_STREAMS:0] timeout_grant;
  logic [$clog2(NUM_STREAMS+1)-1:0] timeout_index;
  logic timeout_any;
  logic [NUM_STREAMS:0][JOB_W-1:0] timeout_jobs;

  assign timeout_request = {
    rd_timeout_valid && TIMEOUT_REPORTED[rd_timeout_stream], wr_timeout_valid & TIMEOUT_REPORTED
  };
  assign timeout_jobs = {rd_timeout_job, wr_timeout_job};

  arr_rr_arb #(
      .N(NUM_STREAMS + 1)
  ) timeout_arb (
      .clk        (clk),
      .rst_n      (core_reset_n),
      .request    (timeout_request),
      .advance    (1'b1),
      .grant      (timeout_grant),
      .grant_index(timeout_index),
      .grant_valid(timeout_any)
  );

  assign rd_timeout_ready = timeout_grant[NUM_STREAMS] || !TIMEOUT_REPORTED[rd_timeout_stream];
  assign wr_timeout_ready = timeout_grant[NUM_STREAMS-1:0] | ~TIMEOUT_REPORTED;

  always_ff @(posedge clk or negedge core_reset_n) begin
    if (!core_reset_n) begin
      dma_err_timeout_valid <= 1'b0;
      dma_err_timeout_job   <= '0;
    end else begin
      dma_err_timeout_valid <= timeout_any;
      if (timeout_any) begin
        dma_err_timeout_job <= timeout_jobs[timeout_index];
      end
    end
  end

  // Bus error reports, one per cycle. A source that fails again before its report
  // leaves is dropped, since the error manager keeps only the first error anyway.
  logic [ERR_SOURCES-1:0] err_valid;
  dma_err_t [ERR_SOURCES-1:0] err_in;
  logic [ERR_SOURCES-1:0] err_pending;
  dma_err_t [ERR_SOURCES-1:0] err_held;
  logic [ERR_SOURCES-1:0] err_winner;
  logic [$clog2(ERR_SOURCES)-1:0] err_index;
  logic err_any;

  // The host reports errors of the descriptor, completion and message streams itself,
  // because it knows their ring
  localparam logic [NUM_STREAMS-1:0] ERR_REPORTED = ~(NUM_STREAMS'(1) << STREAM_DESC |
      NUM_STREAMS'(1) << STREAM_CQ | NUM_STREAMS'(1) << STREAM_MSG);

  assign err_valid = {
    wr_list_err_valid & ERR_REPORTED,
    rd_list_err_valid & ERR_REPORTED,
    wr_err_valid & ERR_REPORTED,
    rd_err_valid & ERR_REPORTED
  };
  assign err_in = {wr_list_err, rd_list_err, wr_err, rd_err};

  arr_rr_arb #(
      .N(ERR_SOURCES)
  ) err_arb (
      .clk        (clk),
      .rst_n      (core_reset_n),
      .request    (err_pending),
      .advance    (1'b1),
      .grant      (err_winner),
      .grant_index(err_index),
      .grant_valid(err_any)
  );

  always_ff @(posedge clk or negedge core_reset_n) begin
    if (!core_reset_n) begin
      err_pending <= '0;
      dma_host_err_valid <= 1'b0;
      dma_host_err <= '0;
    end else begin
      err_pending <= (err_pending & ~err_winner) | err_valid;
      dma_host_err_valid <= err_any;
      if (err_any) begin
        dma_host_err.unit <= UNIT_DMA;
        dma_host_err.code <= ST_BUS_ERROR;
        dma_host_err.ring <= '0;
        dma_host_err.job  <= err_held[err_index].job;
        dma_host_err.addr <= err_held[err_index].addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (err_valid[source] && (!err_pending[source] || err_winner[source])) begin
        err_held[source] <= err_in[source];
      end
    end
  end

endmodule
