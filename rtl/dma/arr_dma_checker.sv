// Stream beat shape, idle flag, soft reset notice and bulk read share of the DMA
module arr_dma_checker
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             core_rst_n,
    input logic                             host_core_reset,
    input logic         [  NUM_STREAMS-1:0] rd_data_valid,
    input dma_rd_beat_t [  NUM_STREAMS-1:0] rd_data,
    input logic                             dma_host_idle,
    input logic         [  NUM_STREAMS-1:0] ar_grant,
    input logic         [  NUM_STREAMS-1:0] rd_returned,
    input logic         [OUTSTANDING_W-1:0] rd_pool_count
);

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_stream
    assert_rd_data_dense :
    assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n)
        rd_data_valid[stream] |-> rd_data[stream].bytes != '0 && rd_data[stream].bytes <= 6'd32
        && (rd_data[stream].last || rd_data[stream].bytes == 6'd32));
  end

  // The front end's drain needs this cycle of notice
  assert_soft_reset_notice :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      core_rst_n
  ) |-> $past(
      host_core_reset
  ));

  assert_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !dma_host_idle);

  // Reads out per stream, and the bulk share they hold
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_out;
  logic [OUTSTANDING_W:0] rd_pool_expected;

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (!rst_n || !core_rst_n) begin
        rd_out[stream] <= '0;
      end else begin
        rd_out[stream] <= rd_out[stream] + OUTSTANDING_W'(ar_grant[stream])
            - OUTSTANDING_W'(rd_returned[stream]);
      end
    end
  end

  always_comb begin
    rd_pool_expected = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (stream_bulk(stream_e'(stream))) begin
        rd_pool_expected += (OUTSTANDING_W + 1)'(rd_out[stream]);
      end else if (rd_out[stream] > OUTSTANDING_W'(CONTROL_CAP)) begin
        rd_pool_expected += (OUTSTANDING_W + 1)'(rd_out[stream] - OUTSTANDING_W'(CONTROL_CAP));
      end
    end
  end

  assert_rd_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n)
      (OUTSTANDING_W + 1)'(rd_pool_count) == rd_pool_expected
      && 32'(rd_pool_count) <= READ_BULK_LIMIT);

endmodule

bind arr_dma arr_dma_checker dma_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .host_core_reset(host_core_reset),
    .rd_data_valid  (rd_data_valid),
    .rd_data        (rd_data),
    .dma_host_idle  (dma_host_idle),
    .ar_grant       (ar_grant),
    .rd_returned    (rd_returned),
    .rd_pool_count  (rd_pool_count)
);

// Stream ports, quiet while either reset is asserted
bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(dma_cmd_t)),
    .CHANNELS       (2 * NUM_STREAMS),
    .RESET_READY_LOW('1)
) cmd_checker (
    .clk    (clk),
    .rst_n  (rst_n && core_rst_n),
    .valid  ({rd_cmd_valid, wr_cmd_valid}),
    .ready  ({rd_cmd_ready, wr_cmd_ready}),
    .payload({rd_cmd, wr_cmd})
);

bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(dma_rd_beat_t)),
    .CHANNELS       (NUM_STREAMS),
    .RESET_VALID_LOW('1)
) rd_data_checker (
    .clk    (clk),
    .rst_n  (rst_n && core_rst_n),
    .valid  (rd_data_valid),
    .ready  (rd_data_ready),
    .payload(rd_data)
);

bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(dma_wr_beat_t)),
    .CHANNELS       (NUM_STREAMS),
    .RESET_READY_LOW('1)
) wr_data_checker (
    .clk    (clk),
    .rst_n  (rst_n && core_rst_n),
    .valid  (wr_data_valid),
    .ready  (wr_data_ready),
    .payload(wr_data)
);

bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(dma_wr_resp_t)),
    .CHANNELS       (NUM_STREAMS),
    .RESET_VALID_LOW('1)
) wr_resp_checker (
    .clk    (clk),
    .rst_n  (rst_n && core_rst_n),
    .valid  (wr_resp_valid),
    .ready  (wr_resp_ready),
    .payload(wr_resp)
);
