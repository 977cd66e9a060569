// Harness for the DMA unit tests: stream arrays as flat vectors, AXI as plain wires
module dma_tb
  import arr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,
    input logic host_core_reset,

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

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    input  logic                    err_dma_wdog_tick,
    input  logic [WDOG_LIMIT_W-1:0] err_dma_wdog_limit,
    output logic                    dma_err_timeout_valid,
    output logic [       JOB_W-1:0] dma_err_timeout_job,

    output logic              dma_host_idle,
    output logic              dma_host_err_valid,
    output logic [ADDR_W-1:0] dma_host_err_addr,
    output logic [ JOB_W-1:0] dma_host_err_job,
    output logic [       7:0] dma_host_err_code,
    output logic [       3:0] dma_host_err_unit
);

  axi_ax_t aw;
  axi_w_t w;
  axi_b_t b;
  axi_ax_t ar;
  axi_r_t r;
  err_event_t err;

  arr_dma dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .core_rst_n        (core_rst_n),
      .host_core_reset   (host_core_reset),
      .rd_cmd_valid      (rd_cmd_valid),
      .rd_cmd_ready      (rd_cmd_ready),
      .rd_cmd            (rd_cmd),
      .rd_data_valid     (rd_data_valid),
      .rd_data_ready     (rd_data_ready),
      .rd_data           (rd_data),
      .wr_cmd_valid      (wr_cmd_valid),
      .wr_cmd_ready      (wr_cmd_ready),
      .wr_cmd            (wr_cmd),
      .wr_data_valid     (wr_data_valid),
      .wr_data_ready     (wr_data_ready),
      .wr_data           (wr_data),
      .wr_resp_valid     (wr_resp_valid),
      .wr_resp_ready     (wr_resp_ready),
      .wr_resp           (wr_resp),
      .m_aw_valid        (m_axi_awvalid),
      .m_aw_ready        (m_axi_awready),
      .m_aw              (aw),
      .m_w_valid         (m_axi_wvalid),
      .m_w_ready         (m_axi_wready),
      .m_w               (w),
      .m_b_valid         (m_axi_bvalid),
      .m_b_ready         (m_axi_bready),
      .m_b               (b),
      .m_ar_valid        (m_axi_arvalid),
      .m_ar_ready        (m_axi_arready),
      .m_ar              (ar),
      .m_r_valid         (m_axi_rvalid),
      .m_r_ready         (m_axi_rready),
      .m_r               (r),
      .err_dma_wdog_tick    (err_dma_wdog_tick),
      .err_dma_wdog_limit   (err_dma_wdog_limit),
      .dma_err_timeout_valid(dma_err_timeout_valid),
      .dma_err_timeout_job  (dma_err_timeout_job),
      .dma_host_idle     (dma_host_idle),
      .dma_host_err_valid(dma_host_err_valid),
      .dma_host_err      (err)
  );

  assign m_axi_awid = aw.id;
  assign m_axi_awaddr = aw.addr;
  assign m_axi_awlen = aw.len;
  assign m_axi_awsize = aw.size;
  assign m_axi_awburst = aw.burst;
  assign m_axi_wdata = w.data;
  assign m_axi_wstrb = w.strb;
  assign m_axi_wlast = w.last;
  assign b.id = m_axi_bid;
  assign b.resp = m_axi_bresp;
  assign m_axi_arid = ar.id;
  assign m_axi_araddr = ar.addr;
  assign m_axi_arlen = ar.len;
  assign m_axi_arsize = ar.size;
  assign m_axi_arburst = ar.burst;
  assign r.id = m_axi_rid;
  assign r.data = m_axi_rdata;
  assign r.resp = m_axi_rresp;
  assign r.last = m_axi_rlast;
  assign dma_host_err_addr = err.addr;
  assign dma_host_err_job = err.job;
  assign dma_host_err_code = err.code;
  assign dma_host_err_unit = err.unit;

endmodule
