// Host and ring interface
//
// The register port and the soft reset sequencer run on rst_n. The register
// file, the ring state, descriptor fetch and interrupt messages run on
// core_rst_n. Core register accesses go through a three-stage pipeline
// (decode, read, write-back) so that partial-strobe writes merge with the
// current value.
module arr_host
  import arr_pkg::*;
  import arr_host_pkg::*;
  import arr_drbg_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS = 256,
    parameter bit PKA_EN = 1'b1,
    parameter bit CHACHA_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic host_core_reset,
    input  logic dma_host_idle,

    output logic         host_dma_rd_cmd_valid,
    input  logic         dma_host_rd_cmd_ready,
    output dma_cmd_t     host_dma_rd_cmd,
    input  logic         dma_host_rd_data_valid,
    output logic         host_dma_rd_data_ready,
    input  dma_rd_beat_t dma_host_rd_data,

    output logic         host_dma_wr_cmd_valid,
    input  logic         dma_host_wr_cmd_ready,
    output dma_cmd_t     host_dma_wr_cmd,
    output logic         host_dma_wr_data_valid,
    input  logic         dma_host_wr_data_ready,
    output dma_wr_beat_t host_dma_wr_data,
    input  logic         dma_host_wr_resp_valid,
    output logic         host_dma_wr_resp_ready,
    input  dma_wr_resp_t dma_host_wr_resp,

    output logic                     host_sched_desc_valid,
    input  logic                     sched_host_desc_ready,
    output fetch_desc_t              host_sched_desc,
    input  logic                     sched_host_retire_valid,
    input  retire_t                  sched_host_retire,
    output logic                     host_sched_ring_clear_valid,
    output logic        [RING_W-1:0] host_sched_ring_clear_ring,
    input  logic                     sched_host_slot_valid,
    input  logic        [RING_W-1:0] sched_host_slot_ring,
    input  logic                     sched_host_slot_release,

    output logic [ADDR_W-1:0] host_sa_table_base,
    output logic              host_sa_key_load,
    output logic              host_sa_zeroize,
    input  logic              sa_host_key_loaded,
    input  logic              sa_host_zeroize_busy,

    output logic                              host_drbg_cmd_valid,
    output drbg_cmd_e                         host_drbg_cmd,
    output logic                              host_drbg_extra_valid,
    output logic      [    EXTRA_BYTES*8-1:0] host_drbg_extra,
    output logic      [     RCT_CUTOFF_W-1:0] host_drbg_rct_cutoff,
    output logic      [     APT_CUTOFF_W-1:0] host_drbg_apt_cutoff,
    output logic      [RESEED_INTERVAL_W-1:0] host_drbg_reseed_interval,
    input  logic                              drbg_host_instantiated,
    input  logic                              drbg_host_health_failed,
    input  logic                              drbg_host_busy,

    input  logic                esp_host_sa_irq_valid,
    output logic                host_esp_sa_irq_ready,
    input  logic [SA_IDX_W-1:0] esp_host_sa_irq_sa,

    input logic       [NUM_ERR_SRC-1:0] unit_host_err_valid,
    input err_event_t [NUM_ERR_SRC-1:0] unit_host_err,

    output logic                   host_err_reg_req_valid,
    output logic [AXIL_ADDR_W-1:0] host_err_reg_req_addr,
    input  logic [AXIL_DATA_W-1:0] err_host_reg_read_data,
    output logic                   host_err_reg_write_valid,
    output logic [AXIL_ADDR_W-1:0] host_err_reg_write_addr,
    output logic [AXIL_DATA_W-1:0] host_err_reg_write_data
);

  localparam logic [AXIL_ADDR_W-1:0] RING_SPACE_END =
      AXIL_ADDR_W'(RING_REG_BASE + RING_REG_STRIDE * NUM_RINGS);

  // Register port
  logic core_fatal;
  logic core_req_valid;
  reg_req_t core_req;
  logic core_resp_valid;
  logic [AXIL_DATA_W-1:0] core_resp_data;

  // Core register pipeline
  logic decode_valid;
  reg_req_t decode_req;
  logic decode_ring_space;
  logic [RING_W-1:0] decode_ring;
  logic read_valid;
  reg_req_t read_req;
  logic read_ring_space;
  logic [RING_W-1:0] read_ring;
  logic [AXIL_DATA_W-1:0] read_data;
  logic [AXIL_DATA_W-1:0] strobe_mask;
  logic [AXIL_DATA_W-1:0] ring_read_data;
  logic core_ring_space;
  logic [RING_W-1:0] core_ring;
  logic ring_lookup_valid;
  logic ring_read_valid;
  logic ring_read_ready;
  logic decode_ready;
  logic [AXIL_DATA_W-1:0] global_read_data;
  logic [AXIL_DATA_W-1:0] drbg_read_data;
  logic ring_write_valid;
  logic global_write_valid;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [RING_W-1:0] write_ring;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [AXIL_DATA_W-1:0] write_bits;

  // Fetch and ring state
  logic [NUM_RINGS-1:0] ring_eligible;
  logic [NUM_RINGS-1:0] ring_can_fetch;
  logic snap_valid;
  logic [RING_W-1:0] snap_ring;
  logic snap_stall;
  ring_snapshot_t snapshot;
  logic [INFLIGHT_W-1:0] shared_free;
  logic issue_valid;
  logic [RING_W-1:0] issue_ring;
  logic [BURST_W-1:0] issue_count;

  // Interrupts and errors
  logic [NUM_RINGS-1:0] irq_pending;
  logic irq_take_valid;
  logic [RING_W-1:0] irq_take_ring;
  logic msg_read_valid;
  logic [RING_W-1:0] msg_ring;
  logic [ADDR_W-1:0] msg_irq_addr;
  logic [31:0] msg_irq_data;
  logic err_irq_pending;
  logic err_irq_take;
  logic [ADDR_W-1:0] err_irq_addr;
  logic [31:0] err_irq_data;
  logic [ADDR_W-1:0] sa_irq_addr;
  logic [15:0] sa_irq_data_high;
  logic [ERR_SOURCES-1:0] error_valid;
  err_event_t [ERR_SOURCES-1:0] error_event;

  arr_host_axil axil (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_rst_n     (core_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .host_core_reset(host_core_reset),
      .dma_host_idle  (dma_host_idle),
      .core_fatal     (core_fatal),
      .core_req_valid (core_req_valid),
      .core_req       (core_req),
      .core_resp_valid(core_resp_valid),
      .core_resp_data (core_resp_data)
  );

  // Decode. A ring register held in RAM is read as the request arrives, and when the RAM
  // is taken then, the access waits here until its read is done.
  assign core_ring_space = (core_req.addr >= RING_REG_BASE) && (core_req.addr < RING_SPACE_END);
  assign core_ring = RING_W'((core_req.addr - RING_REG_BASE) >> 7);
  assign ring_lookup_valid = core_req_valid && core_ring_space;
  assign ring_read_valid = decode_valid && decode_ring_space;
  assign decode_ready = !decode_ring_space || ring_read_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      decode_valid <= 1'b0;
      read_valid <= 1'b0;
      core_resp_valid <= 1'b0;
      ring_write_valid <= 1'b0;
      global_write_valid <= 1'b0;
    end else begin
      decode_valid <= core_req_valid || (decode_valid && !decode_ready);
      read_valid <= decode_valid && decode_ready;
      core_resp_valid <= read_valid;
      ring_write_valid <= read_valid && read_req.write && read_ring_space;
      global_write_valid <= read_valid && read_req.write && !read_ring_space;
    end
  end

  always_ff @(posedge clk) begin
    if (core_req_valid) begin
      decode_req <= core_req;
      decode_ring_space <= core_ring_space;
      decode_ring <= core_ring;
    end
  end

  // Read
  always_ff @(posedge clk) begin
    if (decode_valid && decode_ready) begin
      read_req <= decode_req;
      read_ring_space <= decode_ring_space;
      read_ring <= decode_ring;
      if (decode_ring_space) begin
        read_data <= ring_read_data;
      end else if (decode_req.addr >= REG_ERR_WINDOW_BASE && decode_req.addr < REG_ERR_WINDOW_END) begin
        read_data <= err_host_reg_read_data;
      end else if (decode_req.addr < RING_REG_BASE) begin
        read_data <= global_read_data | drbg_read_data;
      end else begin
        read_data <= '0;
      end
    end
  end

  // Merge and write back
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      strobe_mask[8*i+:8] = {8{read_req.strb[i]}};
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      core_resp_data <= read_data;
      write_addr <= read_req.addr;
      write_ring <= read_ring;
      write_data <= (read_data & ~strobe_mask) | (read_req.data & strobe_mask);
      write_bits <= read_req.data & strobe_mask;
    end
  end

  // The error manager answers its window one cycle after the request, in time for the
  // read stage
  assign host_err_reg_req_valid = core_req_valid;
  assign host_err_reg_req_addr = core_req.addr;
  assign host_err_reg_write_valid = global_write_valid;
  assign host_err_reg_write_addr = write_addr;
  assign host_err_reg_write_data = write_data;

  arr_host_global #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS),
      .PKA_EN   (PKA_EN),
      .CHACHA_EN(CHACHA_EN)
  ) global_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .reg_write_valid     (global_write_valid),
      .reg_write_addr      (write_addr[AXIL_ADDR_W-1:2]),
      .reg_write_data      (write_data),
      .reg_write_bits      (write_bits),
      .reg_read_addr       (decode_req.addr[AXIL_ADDR_W-1:2]),
      .reg_read_data       (global_read_data),
      .error_valid         (error_valid),
      .error_event         (error_event),
      .core_fatal          (core_fatal),
      .err_irq_pending     (err_irq_pending),
      .err_irq_take        (err_irq_take),
      .err_irq_addr        (err_irq_addr),
      .err_irq_data        (err_irq_data),
      .sa_irq_addr         (sa_irq_addr),
      .sa_irq_data_high    (sa_irq_data_high),
      .host_sa_table_base  (host_sa_table_base),
      .host_sa_key_load    (host_sa_key_load),
      .host_sa_zeroize     (host_sa_zeroize),
      .sa_host_key_loaded  (sa_host_key_loaded),
      .sa_host_zeroize_busy(sa_host_zeroize_busy)
  );

  arr_host_drbg drbg_regs (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .reg_write_valid          (global_write_valid),
      .reg_write_addr           (write_addr[AXIL_ADDR_W-1:2]),
      .reg_write_data           (write_data),
      .reg_write_bits           (write_bits),
      .reg_read_addr            (decode_req.addr[AXIL_ADDR_W-1:2]),
      .reg_read_data            (drbg_read_data),
      .zeroize                  (host_sa_zeroize),
      .host_drbg_cmd_valid      (host_drbg_cmd_valid),
      .host_drbg_cmd            (host_drbg_cmd),
      .host_drbg_extra_valid    (host_drbg_extra_valid),
      .host_drbg_extra          (host_drbg_extra),
      .host_drbg_rct_cutoff     (host_drbg_rct_cutoff),
      .host_drbg_apt_cutoff     (host_drbg_apt_cutoff),
      .host_drbg_reseed_interval(host_drbg_reseed_interval),
      .drbg_host_instantiated   (drbg_host_instantiated),
      .drbg_host_health_failed  (drbg_host_health_failed),
      .drbg_host_busy           (drbg_host_busy)
  );

  arr_host_rings #(
      .NUM_RINGS(NUM_RINGS),
      .NUM_JOBS (NUM_JOBS)
  ) rings (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .reg_write_valid            (ring_write_valid),
      .reg_write_ring             (write_ring),
      .reg_write_offset           (write_addr[REG_OFFSET_W-1:0]),
      .reg_write_data             (write_data),
      .reg_write_bits             (write_bits),
      .reg_lookup_valid           (ring_lookup_valid),
      .reg_lookup_ring            (core_ring),
      .reg_lookup_offset          (core_req.addr[REG_OFFSET_W-1:0]),
      .reg_read_ring              (decode_ring),
      .reg_read_valid             (ring_read_valid),
      .reg_read_ready             (ring_read_ready),
      .reg_read_offset            (decode_req.addr[REG_OFFSET_W-1:0]),
      .reg_read_data              (ring_read_data),
      .ring_eligible              (ring_eligible),
      .ring_can_fetch             (ring_can_fetch),
      .snap_valid                 (snap_valid),
      .snap_ring                  (snap_ring),
      .snap_stall                 (snap_stall),
      .snapshot                   (snapshot),
      .shared_free                (shared_free),
      .issue_valid                (issue_valid),
      .issue_ring                 (issue_ring),
      .issue_count                (issue_count),
      .sched_host_retire_valid    (sched_host_retire_valid),
      .sched_host_retire          (sched_host_retire),
      .cq_error_valid             (error_valid[ERR_SRC_CQ_WRITE]),
      .cq_error_event             (error_event[ERR_SRC_CQ_WRITE]),
      .host_sched_ring_clear_valid(host_sched_ring_clear_valid),
      .host_sched_ring_clear_ring (host_sched_ring_clear_ring),
      .sched_host_slot_valid      (sched_host_slot_valid),
      .sched_host_slot_ring       (sched_host_slot_ring),
      .sched_host_slot_release    (sched_host_slot_release),
      .irq_pending                (irq_pending),
      .irq_take_valid             (irq_take_valid),
      .irq_take_ring              (irq_take_ring),
      .msg_read_valid             (msg_read_valid),
      .msg_ring                   (msg_ring),
      .msg_irq_addr               (msg_irq_addr),
      .msg_irq_data               (msg_irq_data)
  );

  arr_host_fetch #(
      .NUM_RINGS(NUM_RINGS)
  ) fetch (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .ring_eligible         (ring_eligible),
      .ring_can_fetch        (ring_can_fetch),
      .snap_valid            (snap_valid),
      .snap_ring             (snap_ring),
      .snap_stall            (snap_stall),
      .snapshot              (snapshot),
      .shared_free           (shared_free),
      .issue_valid           (issue_valid),
      .issue_ring            (issue_ring),
      .issue_count           (issue_count),
      .host_dma_rd_cmd_valid (host_dma_rd_cmd_valid),
      .dma_host_rd_cmd_ready (dma_host_rd_cmd_ready),
      .host_dma_rd_cmd       (host_dma_rd_cmd),
      .dma_host_rd_data_valid(dma_host_rd_data_valid),
      .host_dma_rd_data_ready(host_dma_rd_data_ready),
      .dma_host_rd_data      (dma_host_rd_data),
      .host_sched_desc_valid (host_sched_desc_valid),
      .sched_host_desc_ready (sched_host_desc_ready),
      .host_sched_desc       (host_sched_desc),
      .desc_error_valid      (error_valid[ERR_SRC_DESC_READ]),
      .desc_error_event      (error_event[ERR_SRC_DESC_READ])
  );

  arr_host_msg #(
      .NUM_RINGS(NUM_RINGS)
  ) msg (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .irq_pending           (irq_pending),
      .irq_take_valid        (irq_take_valid),
      .irq_take_ring         (irq_take_ring),
      .msg_read_valid        (msg_read_valid),
      .msg_ring              (msg_ring),
      .msg_irq_addr          (msg_irq_addr),
      .msg_irq_data          (msg_irq_data),
      .err_irq_pending       (err_irq_pending),
      .err_irq_take          (err_irq_take),
      .err_irq_addr          (err_irq_addr),
      .err_irq_data          (err_irq_data),
      .sa_irq_addr           (sa_irq_addr),
      .sa_irq_data_high      (sa_irq_data_high),
      .esp_host_sa_irq_valid (esp_host_sa_irq_valid),
      .host_esp_sa_irq_ready (host_esp_sa_irq_ready),
      .esp_host_sa_irq_sa    (esp_host_sa_irq_sa),
      .host_dma_wr_cmd_valid (host_dma_wr_cmd_valid),
      .dma_host_wr_cmd_ready (dma_host_wr_cmd_ready),
      .host_dma_wr_cmd       (host_dma_wr_cmd),
      .host_dma_wr_data_valid(host_dma_wr_data_valid),
      .dma_host_wr_data_ready(dma_host_wr_data_ready),
      .host_dma_wr_data      (host_dma_wr_data),
      .dma_host_wr_resp_valid(dma_host_wr_resp_valid),
      .host_dma_wr_resp_ready(host_dma_wr_resp_ready),
      .dma_host_wr_resp      (dma_host_wr_resp),
      .msg_error_valid       (error_valid[ERR_SRC_MSG_WRITE]),
      .msg_error_event       (error_event[ERR_SRC_MSG_WRITE])
  );

  assign error_valid[NUM_ERR_SRC-1:0] = unit_host_err_valid;
  assign error_event[NUM_ERR_SRC-1:0] = unit_host_err;

endmodule
