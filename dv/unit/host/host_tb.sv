// Harness for arr_host: top-level reset synchronizers and flattened stream fields
module host_tb
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256
) (
    input  logic clk,
    input  logic rst_n,
    output logic core_rst_n,
    output logic host_core_reset,
    input  logic dma_host_idle,

    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic         rd_cmd_valid,
    input  logic         rd_cmd_ready,
    output logic [ 63:0] rd_cmd_addr,
    output logic [ 16:0] rd_cmd_length,
    output logic [ 16:0] rd_cmd_offset,
    output logic [  4:0] rd_cmd_sg_count,
    output logic [  7:0] rd_cmd_job,
    output logic [  4:0] rd_cmd_slot,
    input  logic         rd_data_valid,
    output logic         rd_data_ready,
    input  logic [255:0] rd_data_data,
    input  logic [  5:0] rd_data_bytes,
    input  logic         rd_data_last,
    input  logic         rd_data_error,

    output logic        wr_cmd_valid,
    input  logic        wr_cmd_ready,
    output logic [63:0] wr_cmd_addr,
    output logic [16:0] wr_cmd_length,
    output logic [16:0] wr_cmd_offset,
    output logic [ 4:0] wr_cmd_sg_count,
    output logic        wr_data_valid,
    input  logic        wr_data_ready,
    output logic [31:0] wr_data_word,
    output logic [ 5:0] wr_data_bytes,
    output logic        wr_data_last,
    input  logic        wr_resp_valid,
    output logic        wr_resp_ready,
    input  logic        wr_resp_error,

    output logic         desc_valid,
    input  logic         desc_ready,
    output logic [511:0] desc_data,
    output logic [  5:0] desc_ring,
    output logic [ 15:0] desc_index,
    output logic [ 63:0] desc_cq_addr,
    output logic         desc_cq_phase,
    output logic         desc_fetch_error,

    input  logic       retire_valid,
    input  logic [5:0] retire_ring,
    input  logic [2:0] retire_count,
    input  logic       retire_cq_error,
    input  logic       retire_dropped,
    output logic       ring_clear_valid,
    output logic [5:0] ring_clear_ring,
    input  logic       slot_valid,
    input  logic [5:0] slot_ring,
    input  logic       slot_release,

    output logic [63:0] sa_table_base,
    output logic        sa_key_load,
    output logic        sa_zeroize,
    input  logic        sa_key_loaded,
    input  logic        sa_zeroize_busy,
    input  logic        sa_irq_valid,
    output logic        sa_irq_ready,
    input  logic [15:0] sa_irq_sa,

    input logic [  4:0] err_valid,
    input logic [ 19:0] err_unit,
    input logic [ 39:0] err_code,
    input logic [ 29:0] err_ring,
    input logic [ 39:0] err_job,
    input logic [319:0] err_addr
);

  logic rst_n_sync;
  logic core_rst_n_raw;
  dma_cmd_t rd_cmd;
  dma_rd_beat_t rd_beat;
  dma_cmd_t wr_cmd;
  dma_wr_beat_t wr_beat;
  dma_wr_resp_t wr_resp;
  fetch_desc_t desc;
  retire_t retire;
  err_event_t [NUM_ERR_SRC-1:0] err;

  // DRBG registers, covered at the top level
  logic drbg_cmd_valid;
  arr_drbg_pkg::drbg_cmd_e drbg_cmd;
  logic drbg_extra_valid;
  logic [arr_drbg_pkg::EXTRA_BYTES*8-1:0] drbg_extra;
  logic [arr_drbg_pkg::RCT_CUTOFF_W-1:0] drbg_rct_cutoff;
  logic [arr_drbg_pkg::APT_CUTOFF_W-1:0] drbg_apt_cutoff;
  logic [arr_drbg_pkg::RESEED_INTERVAL_W-1:0] drbg_reseed_interval;

  arr_reset_sync block_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  assign core_rst_n_raw = rst_n_sync && !host_core_reset;

  arr_reset_sync core_reset_sync (
      .clk      (clk),
      .rst_n_in (core_rst_n_raw),
      .rst_n_out(core_rst_n)
  );

  assign rd_cmd_addr = rd_cmd.addr;
  assign rd_cmd_length = rd_cmd.length;
  assign rd_cmd_offset = rd_cmd.offset;
  assign rd_cmd_sg_count = rd_cmd.sg_count;
  assign rd_cmd_job = rd_cmd.job;
  assign rd_cmd_slot = rd_cmd.slot;

  assign rd_beat.data = rd_data_data;
  assign rd_beat.bytes = rd_data_bytes;
  assign rd_beat.last = rd_data_last;
  assign rd_beat.error = rd_data_error;
  assign rd_beat.job = '0;
  assign rd_beat.slot = '0;

  assign wr_cmd_addr = wr_cmd.addr;
  assign wr_cmd_length = wr_cmd.length;
  assign wr_cmd_offset = wr_cmd.offset;
  assign wr_cmd_sg_count = wr_cmd.sg_count;
  assign wr_data_word = wr_beat.data[31:0];
  assign wr_data_bytes = wr_beat.bytes;
  assign wr_data_last = wr_beat.last;
  assign wr_resp.job = '0;
  assign wr_resp.slot = '0;
  assign wr_resp.error = wr_resp_error;

  assign desc_data = desc.desc;
  assign desc_ring = desc.ring;
  assign desc_index = desc.desc_index;
  assign desc_cq_addr = desc.cq_addr;
  assign desc_cq_phase = desc.cq_phase;
  assign desc_fetch_error = desc.fetch_error;

  assign retire.ring = retire_ring;
  assign retire.count = retire_count;
  assign retire.cq_error = retire_cq_error;
  assign retire.dropped = retire_dropped;

  for (genvar i = 0; i < NUM_ERR_SRC; i++) begin : g_err
    assign err[i].unit = unit_e'(err_unit[4*i+:4]);
    assign err[i].code = status_e'(err_code[8*i+:8]);
    assign err[i].ring = err_ring[6*i+:6];
    assign err[i].job  = err_job[8*i+:8];
    assign err[i].addr = err_addr[64*i+:64];
  end

  arr_host #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS),
      .PKA_EN   (1'b1),
      .CHACHA_EN(1'b1)
  ) dut (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .core_rst_n                 (core_rst_n),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .host_core_reset            (host_core_reset),
      .dma_host_idle              (dma_host_idle),
      .host_dma_rd_cmd_valid      (rd_cmd_valid),
      .dma_host_rd_cmd_ready      (rd_cmd_ready),
      .host_dma_rd_cmd            (rd_cmd),
      .dma_host_rd_data_valid     (rd_data_valid),
      .host_dma_rd_data_ready     (rd_data_ready),
      .dma_host_rd_data           (rd_beat),
      .host_dma_wr_cmd_valid      (wr_cmd_valid),
      .dma_host_wr_cmd_ready      (wr_cmd_ready),
      .host_dma_wr_cmd            (wr_cmd),
      .host_dma_wr_data_valid     (wr_data_valid),
      .dma_host_wr_data_ready     (wr_data_ready),
      .host_dma_wr_data           (wr_beat),
      .dma_host_wr_resp_valid     (wr_resp_valid),
      .host_dma_wr_resp_ready     (wr_resp_ready),
      .dma_host_wr_resp           (wr_resp),
      .host_sched_desc_valid      (desc_valid),
      .sched_host_desc_ready      (desc_ready),
      .host_sched_desc            (desc),
      .sched_host_retire_valid    (retire_valid),
      .sched_host_retire          (retire),
      .host_sched_ring_clear_valid(ring_clear_valid),
      .host_sched_ring_clear_ring (ring_clear_ring),
      .sched_host_slot_valid      (slot_valid),
      .sched_host_slot_ring       (slot_ring),
      .sched_host_slot_release    (slot_release),
      .host_sa_table_base         (sa_table_base),
      .host_sa_key_load           (sa_key_load),
      .host_sa_zeroize            (sa_zeroize),
      .sa_host_key_loaded         (sa_key_loaded),
      .sa_host_zeroize_busy       (sa_zeroize_busy),
      .host_drbg_cmd_valid        (drbg_cmd_valid),
      .host_drbg_cmd              (drbg_cmd),
      .host_drbg_extra_valid      (drbg_extra_valid),
      .host_drbg_extra            (drbg_extra),
      .host_drbg_rct_cutoff       (drbg_rct_cutoff),
      .host_drbg_apt_cutoff       (drbg_apt_cutoff),
      .host_drbg_reseed_interval  (drbg_reseed_interval),
      .drbg_host_instantiated     (1'b0),
      .drbg_host_health_failed    (1'b0),
      .drbg_host_busy             (1'b0),
      .esp_host_sa_irq_valid      (sa_irq_valid),
      .host_esp_sa_irq_ready      (sa_irq_ready),
      .esp_host_sa_irq_sa         (sa_irq_sa),
      .unit_host_err_valid        (err_valid),
      .unit_host_err              (err),
      .host_err_reg_req_valid     (),
      .host_err_reg_req_addr      (),
      .err_host_reg_read_data     ('0),
      .host_err_reg_write_valid   (),
      .host_err_reg_write_addr    (),
      .host_err_reg_write_data    ()
  );

endmodule
