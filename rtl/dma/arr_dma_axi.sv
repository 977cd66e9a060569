// AXI front end of the DMA, reset only by rst_n. It owns the AR and AW slices, the W
// order queue and the W beat pipeline, and counts what is outstanding. While the core
// is in soft reset, and afterwards until nothing is outstanding, it drains: accepted
// write bursts are finished with strobes low, R and B are dropped, nothing new leaves.
module arr_dma_axi
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,
    input logic host_core_reset,

    // Core side
    input  logic        ar_in_valid,
    output logic        ar_in_ready,
    input  axi_ax_t     ar_in,
    input  logic        aw_in_valid,
    output logic        aw_in_ready,
    input  axi_ax_t     aw_in,
    input  logic        worder_valid,
    output logic        worder_ready,
    input  dma_worder_t worder,

    output logic [NUM_STREAMS-1:0] wbuf_read,
    input dma_wbuf_t [NUM_STREAMS-1:0] wbuf_read_data,

    output logic   r_out_valid,
    output axi_r_t r_out,
    output logic   b_out_valid,
    output axi_b_t b_out,
    input  logic   r_stall,
    input  logic   b_stall,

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

    output logic host_idle
);

  localparam int unsigned W_QUEUE_DEPTH = 4;
  localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);

  // host_core_reset rises a cycle before core_rst_n falls, so drain is already a flop output
  // in the cycle in which the core's flops clear. That clear is not a timed arc, and drain
  // masks every intake below from the start of the cycle.
  logic drain;
  logic idle;

  // Address slices
  logic ar_slice_ready;
  logic aw_slice_ready;

  arr_reg_slice #(
      .T(axi_ax_t)
  ) ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid && !drain),
      .in_ready (ar_slice_ready),
      .in_data  (ar_in),
      .out_valid(m_ar_valid),
      .out_ready(m_ar_ready),
      .out_data (m_ar)
  );

  arr_reg_slice #(
      .T(axi_ax_t)
  ) aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid && !drain),
      .in_ready (aw_slice_ready),
      .in_data  (aw_in),
      .out_valid(m_aw_valid),
      .out_ready(m_aw_ready),
      .out_data (m_aw)
  );

  assign ar_in_ready = ar_slice_ready && !drain;
  assign aw_in_ready = aw_slice_ready && !drain;

  // W order
  logic worder_fifo_ready;
  logic worder_head_valid;
  logic worder_pop;
  dma_worder_t worder_head;
  logic [$clog2(WRITE_ORDER_DEPTH+1)-1:0] worder_count;

  arr_fifo #(
      .T    (dma_worder_t),
      .DEPTH(WRITE_ORDER_DEPTH)
  ) worder_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (worder_valid && !drain),
      .in_ready (worder_fifo_ready),
      .in_data  (worder),
      .out_valid(worder_head_valid),
      .out_ready(worder_pop),
      .out_data (worder_head),
      .count    (worder_count)
  );

  assign worder_ready = worder_fifo_ready && !drain;

  // W beat pipeline: buffer read, then queue, then slice
  logic [BURST_BEAT_W-1:0] w_beat;
  logic w_issue;
  logic w_skip;
  logic fetch_valid;
  logic fetch_last;
  logic fetch_zero;
  logic fetch_discard;
  logic [STREAM_W-1:0] fetch_stream;
  logic [W_COUNT_W-1:0] w_queue_count;
  logic w_queue_ready;
  logic w_queue_valid;
  logic w_slice_ready;
  axi_w_t w_queue_in;
  axi_w_t w_queue_head;
  dma_wbuf_t fetch_data;

  // Discard entries are dropped whole while draining because their buffer is gone
  assign w_skip = worder_head_valid && drain && worder_head.discard;
  assign w_issue = worder_head_valid && !w_skip
      && (32'(w_queue_count) + 32'(fetch_valid) < W_QUEUE_DEPTH);
  assign worder_pop = w_skip || (w_issue && w_beat == worder_head.beats_m1);

  always_comb begin
    wbuf_read = '0;
    if (w_issue && !drain) begin
      wbuf_read[worder_head.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
      fetch_valid <= 1'b0;
      fetch_last <= 1'b0;
      fetch_zero <= 1'b0;
      fetch_discard <= 1'b0;
      fetch_stream <= '0;
    end else begin
      if (worder_pop) begin
        w_beat <= '0;
      end else if (w_issue) begin
        w_beat <= w_beat + 1'b1;
      end
      fetch_valid <= w_issue;
      fetch_last <= (w_beat == worder_head.beats_m1);
      fetch_zero <= drain;
      fetch_discard <= worder_head.discard;
      fetch_stream <= worder_head.stream;
    end
  end

  assign fetch_data = wbuf_read_data[fetch_stream];
  assign w_queue_in.data = fetch_zero ? '0 : fetch_data.data;
  assign w_queue_in.strb = fetch_zero ? '0 : fetch_data.strb;
  assign w_queue_in.last = fetch_last;

  // Beats are fetched only when the queue has room for them
  logic unused_w_queue_ready;

  assign unused_w_queue_ready = w_queue_ready;

  arr_fifo #(
      .T    (axi_w_t),
      .DEPTH(W_QUEUE_DEPTH)
  ) w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_valid && !fetch_discard),
      .in_ready (w_queue_ready),
      .in_data  (w_queue_in),
      .out_valid(w_queue_valid),
      .out_ready(w_slice_ready),
      .out_data (w_queue_head),
      .count    (w_queue_count)
  );

  arr_reg_slice #(
      .T(axi_w_t)
  ) w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_queue_valid),
      .in_ready (w_slice_ready),
      .in_data  (w_queue_head),
      .out_valid(m_w_valid),
      .out_ready(m_w_ready),
      .out_data (m_w)
  );

  // Responses
  logic [OUTSTANDING_W-1:0] rd_outstanding;
  logic [OUTSTANDING_W-1:0] wr_outstanding;
  logic r_taken;
  logic b_taken;

  assign r_taken = m_r_valid && m_r_ready;
  assign b_taken = m_b_valid && m_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_r_ready <= 1'b0;
      m_b_ready <= 1'b0;
      r_out_valid <= 1'b0;
      b_out_valid <= 1'b0;
      rd_outstanding <= '0;
      wr_outstanding <= '0;
      drain <= 1'b1;
      host_idle <= 1'b0;
    end else begin
      m_r_ready   <= !r_stall || drain;
      m_b_ready   <= !b_stall || drain;
      r_out_valid <= r_taken && !drain;
      b_out_valid <= b_taken && !drain;
      if ((m_ar_valid && m_ar_ready) != (r_taken && m_r.last)) begin
        rd_outstanding <= (r_taken && m_r.last) ? rd_outstanding - 1'b1 : rd_outstanding + 1'b1;
      end
      if ((m_aw_valid && m_aw_ready) != b_taken) begin
        wr_outstanding <= b_taken ? wr_outstanding - 1'b1 : wr_outstanding + 1'b1;
      end
      drain <= host_core_reset || !core_rst_n || (drain && !idle);
      host_idle <= idle;
    end
  end

  always_ff @(posedge clk) begin
    if (r_taken) begin
      r_out <= m_r;
    end
    if (b_taken) begin
      b_out <= m_b;
    end
  end

  assign idle = (rd_outstanding == '0) && (wr_outstanding == '0) && !m_ar_valid && !m_aw_valid
      && (worder_count == '0) && !fetch_valid && (w_queue_count == '0) && !m_w_valid;

endmodule
