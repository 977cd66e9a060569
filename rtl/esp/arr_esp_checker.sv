// Port handshakes and dispatch invariants of the ESP engine
module arr_esp_checker
  import arr_pkg::*;
  import arr_esp_pkg::*;
  import arr_chacha_pkg::chacha_lane_in_t;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                esp_sched_done_valid,
    input logic                                sched_esp_done_ready,
    input job_done_t                           esp_sched_done,
    input logic                                esp_dma_hdr_cmd_valid,
    input logic                                dma_esp_hdr_cmd_ready,
    input dma_cmd_t                            esp_dma_hdr_cmd,
    input logic            [  NUM_FRAMERS-1:0] esp_dma_rd_cmd_valid,
    input logic            [  NUM_FRAMERS-1:0] dma_esp_rd_cmd_ready,
    input dma_cmd_t        [  NUM_FRAMERS-1:0] esp_dma_rd_cmd,
    input logic            [  NUM_FRAMERS-1:0] esp_dma_wr_cmd_valid,
    input logic            [  NUM_FRAMERS-1:0] dma_esp_wr_cmd_ready,
    input dma_cmd_t        [  NUM_FRAMERS-1:0] esp_dma_wr_cmd,
    input logic            [  NUM_FRAMERS-1:0] esp_dma_wr_data_valid,
    input logic            [  NUM_FRAMERS-1:0] dma_esp_wr_data_ready,
    input dma_wr_beat_t    [  NUM_FRAMERS-1:0] esp_dma_wr_data,
    input logic            [    NUM_LANES-1:0] esp_lane_valid,
    input logic            [    NUM_LANES-1:0] lane_esp_ready,
    input lane_in_t        [    NUM_LANES-1:0] esp_lane_block,
    input logic                                esp_chacha_valid,
    input logic                                chacha_esp_ready,
    input chacha_lane_in_t                     esp_chacha_block,
    input logic                                esp_host_sa_irq_valid,
    input logic                                host_esp_sa_irq_ready,
    input logic            [     SA_IDX_W-1:0] esp_host_sa_irq_sa,
    input logic                                esp_sa_state_rd_valid,
    input logic            [   SA_ENTRY_W-1:0] esp_sa_state_rd_entry,
    input logic                                sa_esp_state_rd_valid,
    input logic            [  NUM_FRAMERS-1:0] framer_key_rd_valid,
    input logic            [SA_PORT_LATENCY:0] dispatch_valid_pipe
);

  // Outputs hold until taken
  assert_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_sched_done_valid && !sched_esp_done_ready |=>
      esp_sched_done_valid && $stable(
      esp_sched_done
  ));

  assert_hdr_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_dma_hdr_cmd_valid && !dma_esp_hdr_cmd_ready |=>
      esp_dma_hdr_cmd_valid && $stable(
      esp_dma_hdr_cmd
  ));

  assert_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_host_sa_irq_valid && !host_esp_sa_irq_ready |=>
      esp_host_sa_irq_valid && $stable(
      esp_host_sa_irq_sa
  ));

  assert_chacha_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      esp_chacha_valid && !chacha_esp_ready |=>
      esp_chacha_valid && $stable(
      esp_chacha_block
  ));

  for (genvar lane = 0; lane < NUM_FRAMERS; lane++) begin : gen_stream
    assert_rd_cmd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_dma_rd_cmd_valid[lane] && !dma_esp_rd_cmd_ready[lane] |=>
        esp_dma_rd_cmd_valid[lane] && $stable(
        esp_dma_rd_cmd[lane]
    ));

    assert_rd_cmd_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_dma_rd_cmd_valid[lane] |-> esp_dma_rd_cmd[lane].length != '0);

    assert_wr_cmd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_dma_wr_cmd_valid[lane] && !dma_esp_wr_cmd_ready[lane] |=>
        esp_dma_wr_cmd_valid[lane] && $stable(
        esp_dma_wr_cmd[lane]
    ));

    assert_wr_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_dma_wr_data_valid[lane] && !dma_esp_wr_data_ready[lane] |=>
        esp_dma_wr_data_valid[lane] && $stable(
        esp_dma_wr_data[lane]
    ));

    // Write beats are dense: only the last beat of a command may be short
    assert_wr_data_dense :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_dma_wr_data_valid[lane] && !esp_dma_wr_data[lane].last |->
        esp_dma_wr_data[lane].bytes == BEAT_COUNT_W'(BEAT_BYTES));
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    assert_lane_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        esp_lane_valid[lane] && !lane_esp_ready[lane] |=>
        esp_lane_valid[lane] && $stable(
        esp_lane_block[lane]
    ));
  end

  // The shared key port takes one read a cycle
  assert_key_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(framer_key_rd_valid[NUM_LANES-1] && framer_key_rd_valid[FRAMER_CHACHA]));

  // The SA port answers every state read exactly SA_PORT_LATENCY cycles later
  assert_state_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_esp_state_rd_valid == dispatch_valid_pipe[SA_PORT_LATENCY]);

  assert_read_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid_pipe[0] == esp_sa_state_rd_valid);

  // The two-cycle check relies on one entry never being read in consecutive cycles
  assert_entry_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) esp_sa_state_rd_valid && $past(
      esp_sa_state_rd_valid
  ) |-> esp_sa_state_rd_entry != $past(
      esp_sa_state_rd_entry
  ));

endmodule

bind arr_esp arr_esp_checker checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .esp_sched_done_valid(esp_sched_done_valid),
    .sched_esp_done_ready(sched_esp_done_ready),
    .esp_sched_done(esp_sched_done),
    .esp_dma_hdr_cmd_valid(esp_dma_hdr_cmd_valid),
    .dma_esp_hdr_cmd_ready(dma_esp_hdr_cmd_ready),
    .esp_dma_hdr_cmd(esp_dma_hdr_cmd),
    .esp_dma_rd_cmd_valid(esp_dma_rd_cmd_valid),
    .dma_esp_rd_cmd_ready(dma_esp_rd_cmd_ready),
    .esp_dma_rd_cmd(esp_dma_rd_cmd),
    .esp_dma_wr_cmd_valid(esp_dma_wr_cmd_valid),
    .dma_esp_wr_cmd_ready(dma_esp_wr_cmd_ready),
    .esp_dma_wr_cmd(esp_dma_wr_cmd),
    .esp_dma_wr_data_valid(esp_dma_wr_data_valid),
    .dma_esp_wr_data_ready(dma_esp_wr_data_ready),
    .esp_dma_wr_data(esp_dma_wr_data),
    .esp_lane_valid(esp_lane_valid),
    .lane_esp_ready(lane_esp_ready),
    .esp_lane_block(esp_lane_block),
    .esp_chacha_valid(esp_chacha_valid),
    .chacha_esp_ready(chacha_esp_ready),
    .esp_chacha_block(esp_chacha_block),
    .esp_host_sa_irq_valid(esp_host_sa_irq_valid),
    .host_esp_sa_irq_ready(host_esp_sa_irq_ready),
    .esp_host_sa_irq_sa(esp_host_sa_irq_sa),
    .esp_sa_state_rd_valid(esp_sa_state_rd_valid),
    .esp_sa_state_rd_entry(esp_sa_state_rd_entry),
    .sa_esp_state_rd_valid(sa_esp_state_rd_valid),
    .framer_key_rd_valid(framer_key_rd_valid),
    .dispatch_valid_pipe({
      dispatch.valid_s4, dispatch.valid_s3, dispatch.valid_s2, dispatch.valid_s1
    })
);
