// Stream-side handshakes and internal invariants of the DMA
module arr_dma_checker
  import arr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           core_rst_n,
    input logic         [NUM_STREAMS-1:0] rd_cmd_ready,
    input logic         [NUM_STREAMS-1:0] rd_data_valid,
    input logic         [NUM_STREAMS-1:0] rd_data_ready,
    input dma_rd_beat_t [NUM_STREAMS-1:0] rd_data,
    input logic         [NUM_STREAMS-1:0] wr_cmd_ready,
    input logic         [NUM_STREAMS-1:0] wr_data_ready,
    input logic         [NUM_STREAMS-1:0] wr_resp_valid,
    input logic         [NUM_STREAMS-1:0] wr_resp_ready,
    input dma_wr_resp_t [NUM_STREAMS-1:0] wr_resp,
    input logic                           dma_host_idle
);

  logic in_reset;

  assign in_reset = !rst_n || !core_rst_n;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_stream
    assert_rd_data_held :
    assert property (@(posedge clk) disable iff (in_reset)
        rd_data_valid[stream] && !rd_data_ready[stream] |=> rd_data_valid[stream]);

    assert_rd_data_stable :
    assert property (@(posedge clk) disable iff (in_reset)
        rd_data_valid[stream] && !rd_data_ready[stream] |=> rd_data[stream] == $past(
        rd_data[stream]
    ));

    assert_rd_data_dense :
    assert property (@(posedge clk) disable iff (in_reset)
        rd_data_valid[stream] |-> rd_data[stream].bytes != '0 && rd_data[stream].bytes <= 6'd32
        && (rd_data[stream].last || rd_data[stream].bytes == 6'd32));

    assert_wr_resp_held :
    assert property (@(posedge clk) disable iff (in_reset)
        wr_resp_valid[stream] && !wr_resp_ready[stream] |=> wr_resp_valid[stream]);

    assert_wr_resp_stable :
    assert property (@(posedge clk) disable iff (in_reset)
        wr_resp_valid[stream] && !wr_resp_ready[stream] |=> wr_resp[stream] == $past(
        wr_resp[stream]
    ));

    // Nothing is accepted or offered while the logic behind the port is in reset
    // Power-up values can still show in the first sampled cycle of reset, so the check starts with the second
    assert_stream_quiet :
    assert property (@(posedge clk) in_reset ##1 in_reset |-> !rd_cmd_ready[stream] && !rd_data_valid[stream]
        && !wr_cmd_ready[stream] && !wr_data_ready[stream] && !wr_resp_valid[stream]);
  end

  assert_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !dma_host_idle);

endmodule

bind arr_dma arr_dma_checker dma_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .core_rst_n   (core_rst_n),
    .rd_cmd_ready (rd_cmd_ready),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data      (rd_data),
    .wr_cmd_ready (wr_cmd_ready),
    .wr_data_ready(wr_data_ready),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp_ready(wr_resp_ready),
    .wr_resp      (wr_resp),
    .dma_host_idle(dma_host_idle)
);
