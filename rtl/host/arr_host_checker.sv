// Descriptor read and retire shapes on the host unit ports
module arr_host_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64
) (
    input logic     clk,
    input logic     core_rst_n,
    input logic     host_dma_rd_cmd_valid,
    input logic     sched_host_retire_valid,
    // Only the shape of a read and the ring and count of a retire are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dma_cmd_t host_dma_rd_cmd,
    input retire_t  sched_host_retire
    /* verilator lint_on UNUSEDSIGNAL */
);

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
    .clk                    (clk),
    .core_rst_n             (core_rst_n),
    .host_dma_rd_cmd_valid  (host_dma_rd_cmd_valid),
    .sched_host_retire_valid(sched_host_retire_valid),
    .host_dma_rd_cmd        (host_dma_rd_cmd),
    .sched_host_retire      (sched_host_retire)
);

// Register port, on rst_n
bind arr_host arr_handshake_checker #(
    .CHANNELS       (3),
    .RESET_READY_LOW(3'b111)
) register_request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({s_axil_awvalid, s_axil_wvalid, s_axil_arvalid}),
    .ready  ({s_axil_awready, s_axil_wready, s_axil_arready}),
    .payload('0)
);

bind arr_host arr_handshake_checker #(
    .WIDTH          (AXIL_DATA_W),
    .CHANNELS       (2),
    .RESET_VALID_LOW(2'b11)
) register_response_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({s_axil_bvalid, s_axil_rvalid}),
    .ready  ({s_axil_bready, s_axil_rready}),
    .payload({AXIL_DATA_W'(s_axil_bresp), s_axil_rdata})
);

// Core ports, on core_rst_n
bind arr_host arr_handshake_checker #(
    .WIDTH          ($bits(dma_cmd_t)),
    .CHANNELS       (2),
    .RESET_VALID_LOW(2'b11)
) dma_cmd_checker (
    .clk    (clk),
    .rst_n  (core_rst_n),
    .valid  ({host_dma_rd_cmd_valid, host_dma_wr_cmd_valid}),
    .ready  ({dma_host_rd_cmd_ready, dma_host_wr_cmd_ready}),
    .payload({host_dma_rd_cmd, host_dma_wr_cmd})
);

bind arr_host arr_handshake_checker #(
    .WIDTH          ($bits(dma_wr_beat_t)),
    .RESET_VALID_LOW(1'b1)
) dma_wr_data_checker (
    .clk    (clk),
    .rst_n  (core_rst_n),
    .valid  (host_dma_wr_data_valid),
    .ready  (dma_host_wr_data_ready),
    .payload(host_dma_wr_data)
);

bind arr_host arr_handshake_checker #(
    .WIDTH          ($bits(fetch_desc_t)),
    .RESET_VALID_LOW(1'b1)
) desc_checker (
    .clk    (clk),
    .rst_n  (core_rst_n),
    .valid  (host_sched_desc_valid),
    .ready  (sched_host_desc_ready),
    .payload(host_sched_desc)
);

// Ring clear has no ready, so it is bound with ready high
bind arr_host arr_handshake_checker #(
    .WIDTH          ($bits(dma_rd_beat_t)),
    .CHANNELS       (4),
    .RESET_VALID_LOW(4'b0001),
    .RESET_READY_LOW(4'b1110)
) core_input_checker (
    .clk(clk),
    .rst_n(core_rst_n),
    .valid({
      dma_host_rd_data_valid,
      dma_host_wr_resp_valid,
      esp_host_sa_irq_valid,
      host_sched_ring_clear_valid
    }),
    .ready({host_dma_rd_data_ready, host_dma_wr_resp_ready, host_esp_sa_irq_ready, 1'b1}),
    .payload({
      dma_host_rd_data,
      $bits(dma_rd_beat_t)'(dma_host_wr_resp),
      $bits(dma_rd_beat_t)'(esp_host_sa_irq_sa),
      $bits(dma_rd_beat_t)'(host_sched_ring_clear_ring)
    })
);
