// Handshake and occupancy counters for the throughput runs, bound into arr_top
module arr_top_probe #(
    parameter int unsigned LINKS = 1,
    parameter int unsigned LEVELS = 1
) (
    input logic                         clk,
    input logic [                  7:0] mark,
    input logic [           LINKS-1:0] valid,
    input logic [           LINKS-1:0] ready,
    input logic [LEVELS-1:0][15:0]     level
);

  // A change of mark closes a window: the counts since the last change are printed and cleared
  logic [7:0] mark_seen;
  logic [LINKS-1:0][31:0] transfers;
  logic [LINKS-1:0][31:0] stalls;
  logic [LINKS-1:0][31:0] starves;
  logic [LEVELS-1:0][47:0] level_sum;
  logic [LEVELS-1:0][15:0] level_max;
  logic [31:0] cycles;

  initial begin
    mark_seen = '0;
    transfers = '0;
    stalls = '0;
    starves = '0;
    level_sum = '0;
    level_max = '0;
    cycles = '0;
  end

  always_ff @(posedge clk) begin
    if (mark != mark_seen) begin
      $display("PROBE window %0d cycles %0d", mark_seen, cycles);
      for (int link = 0; link < LINKS; link++) begin
        $display("PROBE link %0d %0d %0d %0d", link, transfers[link], stalls[link], starves[link]);
      end
      for (int index = 0; index < LEVELS; index++) begin
        $display("PROBE level %0d %0d %0d", index, level_sum[index], level_max[index]);
      end
      mark_seen <= mark;
      transfers <= '0;
      stalls <= '0;
      starves <= '0;
      level_sum <= '0;
      level_max <= '0;
      cycles <= '0;
    end else begin
      cycles <= cycles + 1;
      for (int link = 0; link < LINKS; link++) begin
        transfers[link] <= transfers[link] + 32'(valid[link] && ready[link]);
        stalls[link] <= stalls[link] + 32'(valid[link] && !ready[link]);
        starves[link] <= starves[link] + 32'(!valid[link] && ready[link]);
      end
      for (int index = 0; index < LEVELS; index++) begin
        level_sum[index] <= level_sum[index] + 48'(level[index]);
        if (level[index] > level_max[index]) begin
          level_max[index] <= level[index];
        end
      end
    end
  end

endmodule

// Bit order is mirrored by the names in probe_report.py
bind arr_top arr_top_probe #(
    .LINKS (80),
    .LEVELS(15)
) probe (
    .clk  (clk),
    .mark (entropy_data),
    .valid({
        m_axi_rvalid, m_axi_arvalid, m_axi_bvalid, m_axi_wvalid, m_axi_awvalid,
        dma_r_valid, dma_ar_valid, dma_b_valid, dma_w_valid, dma_aw_valid,
        wr_resp_valid, wr_data_valid, wr_cmd_valid, rd_data_valid, rd_cmd_valid,
        esp.egress_done_valid[1:0],
        esp.gen_lane[1].ingress_egress_valid, esp.gen_lane[0].ingress_egress_valid,
        lane_esp_valid, esp_lane_valid, esp.select_ingress_valid,
        esp.dispatch_select_valid[arr_esp_pkg::CLASS_GCM], esp.parse_dispatch_valid,
        esp.fetch_parse_valid,
        sched_host_retire_valid, engine_sched_done_valid[DONE_SRC_ESP:DONE_SRC_SA], sa_esp_hit_valid,
        sched_esp_job_valid, sched_sa_req_valid, host_sched_desc_valid
    }),
    .ready({
        m_axi_rready, m_axi_arready, m_axi_bready, m_axi_wready, m_axi_awready,
        dma_r_ready, dma_ar_ready, dma_b_ready, dma_w_ready, dma_aw_ready,
        wr_resp_ready, wr_data_ready, wr_cmd_ready, rd_data_ready, rd_cmd_ready,
        esp.done_egress_ready[1:0],
        esp.gen_lane[1].egress_ingress_ready, esp.gen_lane[0].egress_ingress_ready,
        esp_lane_ready, lane_esp_ready, esp.ingress_select_ready,
        esp.select_dispatch_ready[arr_esp_pkg::CLASS_GCM], esp.dispatch_parse_ready,
        esp.parse_fetch_ready,
        1'b1, sched_engine_done_ready[DONE_SRC_ESP:DONE_SRC_SA], esp_sa_hit_ready,
        1'b1, sa_sched_req_ready, sched_host_desc_ready
    }),
    .level({
        16'(dma.gen_stream[4].stream_unit.gen_read.stored),
        16'(dma.gen_stream[3].stream_unit.gen_read.stored),
        16'(dma.gen_stream[1].stream_unit.gen_read.stored),
        16'(256 - 32'(dma.gen_stream[4].stream_unit.gen_read.credit)),
        16'(256 - 32'(dma.gen_stream[3].stream_unit.gen_read.credit)),
        16'(128 - 32'(dma.gen_stream[2].stream_unit.gen_read.credit)),
        16'(32 - 32'(dma.gen_stream[1].stream_unit.gen_read.credit)),
        16'(32 - 32'(dma.gen_stream[0].stream_unit.gen_read.credit)),
        16'(dma.gen_stream[8].stream_unit.rd_outstanding),
        16'(dma.gen_stream[7].stream_unit.rd_outstanding),
        16'(dma.gen_stream[4].stream_unit.rd_outstanding),
        16'(dma.gen_stream[3].stream_unit.rd_outstanding),
        16'(dma.gen_stream[2].stream_unit.rd_outstanding),
        16'(dma.gen_stream[1].stream_unit.rd_outstanding),
        16'(dma.gen_stream[0].stream_unit.rd_outstanding)
    })
);
