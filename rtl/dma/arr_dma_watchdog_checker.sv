// Ordering and bookkeeping of the DMA response watchdog
module arr_dma_watchdog_checker
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      r_in_valid,
    input logic [   AXI_ID_W-1:0]                    r_in_id,
    input logic                                      r_discard,
    input logic                                      b_in_valid,
    input logic [   AXI_ID_W-1:0]                    b_in_id,
    input logic                                      b_discard,
    input logic                                      synth_beat,
    input logic                                      b_synth,
    input logic [NUM_STREAMS-1:0]                    rd_fire,
    input logic [NUM_STREAMS-1:0]                    wr_fire,
    input logic [NUM_STREAMS-1:0]                    len_valid,
    input logic [NUM_STREAMS-1:0]                    rd_issue,
    input logic [NUM_STREAMS-1:0]                    wr_issue,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_live,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_real,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_synth,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_live,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_real,
    input logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_synth
);

  // A stand-in never shares a cycle with a passed response
  assert_r_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) synth_beat |-> !(r_in_valid && !r_discard));

  assert_b_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) b_synth |-> !(b_in_valid && !b_discard));

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_stream
    // No newer response of a stream may overtake its stand-ins
    assert_r_no_overtake :
    assert property (@(posedge clk) disable iff (!rst_n)
        r_in_valid && !r_discard && r_in_id == AXI_ID_W'(stream) |-> rd_synth[stream] == '0);

    assert_b_no_overtake :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_in_valid && !b_discard && b_in_id == AXI_ID_W'(stream) |-> wr_synth[stream] == '0);

    // Nothing is issued in a firing cycle
    assert_fire_no_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rd_fire[stream] && rd_issue[stream]) && !(wr_fire[stream] && wr_issue[stream]));

    assert_rd_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_live[stream] <= rd_real[stream] &&
        32'(rd_real[stream]) <= stream_cap(
        stream_e'(stream)
    ));

    assert_wr_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_live[stream] <= wr_real[stream] &&
        32'(wr_real[stream]) <= stream_cap(
        stream_e'(stream)
    ));

    assert_len_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_live[stream] != '0 || rd_synth[stream] != '0 |-> len_valid[stream]);
  end

endmodule

bind arr_dma_watchdog arr_dma_watchdog_checker watchdog_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .r_in_valid(r_in_valid),
    .r_in_id   (r_in.id),
    .r_discard (r_discard),
    .b_in_valid(b_in_valid),
    .b_in_id   (b_in.id),
    .b_discard (b_discard),
    .synth_beat(synth_beat),
    .b_synth   (b_synth),
    .rd_fire   (rd_fire),
    .wr_fire   (wr_fire),
    .len_valid (len_valid),
    .rd_issue  (rd_issue),
    .wr_issue  (wr_issue),
    .rd_live   (rd_live),
    .rd_real   (rd_real),
    .rd_synth  (rd_synth),
    .wr_live   (wr_live),
    .wr_real   (wr_real),
    .wr_synth  (wr_synth)
);

bind arr_dma_watchdog arr_handshake_checker #(
    .WIDTH(JOB_W)
) report_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (timeout_valid),
    .ready  (timeout_ready),
    .payload(timeout_job)
);
