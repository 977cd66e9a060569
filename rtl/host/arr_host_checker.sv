// Handshake and reset checks on the host interface ports
module arr_host_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64
) (
    input logic clk,
    // The reset checks sample rst_n as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic core_rst_n,

    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,

    input logic         host_dma_rd_cmd_valid,
    input logic         dma_host_rd_cmd_ready,
    input dma_cmd_t     host_dma_rd_cmd,
    input logic         host_dma_rd_data_ready,
    input logic         host_dma_wr_cmd_valid,
    input logic         dma_host_wr_cmd_ready,
    input dma_cmd_t     host_dma_wr_cmd,
    input logic         host_dma_wr_data_valid,
    input logic         dma_host_wr_data_ready,
    input dma_wr_beat_t host_dma_wr_data,
    input logic         host_dma_wr_resp_ready,

    input logic        host_sched_desc_valid,
    input logic        sched_host_desc_ready,
    input fetch_desc_t host_sched_desc,
    input logic        sched_host_retire_valid,
    // Only the ring and count of a retire are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t     sched_host_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        host_sched_ring_clear_valid,
    input logic        host_esp_sa_irq_ready
);

  // Nothing is offered or accepted in reset
  // Power-up values can still show in the first sampled cycle of reset, so the check starts with the second
  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  assert_core_quiet_in_reset :
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |->
      !host_dma_rd_cmd_valid && !host_dma_rd_data_ready && !host_dma_wr_cmd_valid &&
      !host_dma_wr_data_valid && !host_dma_wr_resp_ready && !host_sched_desc_valid &&
      !host_sched_ring_clear_valid && !host_esp_sa_irq_ready);

  // Register port responses hold until taken
  assert_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  assert_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // Stream outputs hold until taken
  assert_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      host_dma_rd_cmd_valid && !dma_host_rd_cmd_ready |=>
      host_dma_rd_cmd_valid && $stable(
      host_dma_rd_cmd
  ));

  assert_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      host_dma_wr_cmd_valid && !dma_host_wr_cmd_ready |=>
      host_dma_wr_cmd_valid && $stable(
      host_dma_wr_cmd
  ));

  assert_wr_data_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      host_dma_wr_data_valid && !dma_host_wr_data_ready |=>
      host_dma_wr_data_valid && $stable(
      host_dma_wr_data
  ));

  assert_desc_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      host_sched_desc_valid && !sched_host_desc_ready |=>
      host_sched_desc_valid && $stable(
      host_sched_desc
  ));

  // Descriptor reads stay within one burst of four
  assert_rd_cmd_shape :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      host_dma_rd_cmd_valid |->
      host_dma_rd_cmd.length inside {LEN_W'(64), LEN_W'(128), LEN_W'(192), LEN_W'(256)} &&
      host_dma_rd_cmd.sg_count == '0 && host_dma_rd_cmd.addr[5:0] == '0);

  // Scheduler retires are well formed
  assert_retire_shape :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sched_host_retire_valid |->
      sched_host_retire.count inside {3'd1, 3'd2, 3'd3, 3'd4} &&
      32'(sched_host_retire.ring) < NUM_RINGS);

endmodule

bind arr_host arr_host_checker #(
    .NUM_RINGS(NUM_RINGS)
) checker_inst (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .core_rst_n                 (core_rst_n),
    .s_axil_awready             (s_axil_awready),
    .s_axil_wready              (s_axil_wready),
    .s_axil_arready             (s_axil_arready),
    .s_axil_bvalid              (s_axil_bvalid),
    .s_axil_bready              (s_axil_bready),
    .s_axil_rvalid              (s_axil_rvalid),
    .s_axil_rready              (s_axil_rready),
    .s_axil_rdata               (s_axil_rdata),
    .host_dma_rd_cmd_valid      (host_dma_rd_cmd_valid),
    .dma_host_rd_cmd_ready      (dma_host_rd_cmd_ready),
    .host_dma_rd_cmd            (host_dma_rd_cmd),
    .host_dma_rd_data_ready     (host_dma_rd_data_ready),
    .host_dma_wr_cmd_valid      (host_dma_wr_cmd_valid),
    .dma_host_wr_cmd_ready      (dma_host_wr_cmd_ready),
    .host_dma_wr_cmd            (host_dma_wr_cmd),
    .host_dma_wr_data_valid     (host_dma_wr_data_valid),
    .dma_host_wr_data_ready     (dma_host_wr_data_ready),
    .host_dma_wr_data           (host_dma_wr_data),
    .host_dma_wr_resp_ready     (host_dma_wr_resp_ready),
    .host_sched_desc_valid      (host_sched_desc_valid),
    .sched_host_desc_ready      (sched_host_desc_ready),
    .host_sched_desc            (host_sched_desc),
    .sched_host_retire_valid    (sched_host_retire_valid),
    .sched_host_retire          (sched_host_retire),
    .host_sched_ring_clear_valid(host_sched_ring_clear_valid),
    .host_esp_sa_irq_ready      (host_esp_sa_irq_ready)
);
