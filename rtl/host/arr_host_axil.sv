// Register port front end and soft reset sequencer
//
// We take one AXI4-Lite access at a time. CTRL and STATUS are answered here,
// everything else is passed to the core register pipeline, which answers a few
// cycles later. While a soft reset runs the core is in reset, so those accesses
// are answered here with 0 and writes are dropped.
module arr_host_axil
  import arr_pkg::*;
  import arr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // We also sample the core reset as data. It is released by a
    // synchronizer on clk, so the sample is safe.
    /* verilator lint_off SYNCASYNCNET */
    input logic core_rst_n,
    /* verilator lint_on SYNCASYNCNET */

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
    input  logic core_fatal,

    output logic                       core_req_valid,
    output reg_req_t                   core_req,
    input  logic                       core_resp_valid,
    input  logic     [AXIL_DATA_W-1:0] core_resp_data
);

  localparam int unsigned DRAIN_CYCLES = 4;

  typedef enum logic [1:0] {
    SOFT_IDLE,
    SOFT_ENTER,
    SOFT_DRAIN,
    SOFT_LEAVE
  } soft_state_e;

  soft_state_e soft_state;
  logic [2:0] drain_count;
  logic soft_busy;
  logic core_up;

  logic aw_held;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic w_held;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [3:0] w_strb;
  logic ar_held;
  logic [AXIL_ADDR_W-1:0] ar_addr;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic core_pending;
  logic core_pending_write;
  logic busy;
  logic read_first;
  logic write_ready;
  logic start_read;
  logic start_write;
  logic [AXIL_ADDR_W-1:0] start_addr;
  logic start_local;
  logic start_core;
  logic start_dropped;
  logic soft_request;
  logic [AXIL_DATA_W-1:0] local_read_data;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;

  // Access selection, reads and writes alternate
  assign busy = core_pending || s_axil_bvalid || s_axil_rvalid;
  assign write_ready = aw_held && w_held;
  assign start_addr = (ar_held && (read_first || !write_ready)) ? ar_addr : aw_addr;
  assign start_local = (start_addr[AXIL_ADDR_W-1:2] == REG_CTRL[AXIL_ADDR_W-1:2]) ||
                       (start_addr[AXIL_ADDR_W-1:2] == REG_STATUS[AXIL_ADDR_W-1:2]);

  // Core accesses wait for the core to leave its power-on reset
  assign start_core = !start_local && !soft_busy;
  assign start_dropped = !start_local && soft_busy;

  always_comb begin
    start_read  = 1'b0;
    start_write = 1'b0;
    if (!busy && (start_local || start_dropped || core_up)) begin
      if (ar_held && (read_first || !write_ready)) begin
        start_read = 1'b1;
      end else if (write_ready) begin
        start_write = 1'b1;
      end
    end
  end

  assign soft_request = start_write && start_local &&
                        (aw_addr[AXIL_ADDR_W-1:2] == REG_CTRL[AXIL_ADDR_W-1:2]) &&
                        w_strb[0] && w_data[CTRL_SOFT_RESET] && !soft_busy;

  always_comb begin
    local_read_data = '0;
    if (start_addr[AXIL_ADDR_W-1:2] == REG_CTRL[AXIL_ADDR_W-1:2]) begin
      local_read_data[CTRL_SOFT_RESET] = soft_busy;
    end else begin
      local_read_data[STATUS_SOFT_RESET_BUSY] = soft_busy;
      local_read_data[STATUS_FATAL] = core_fatal && core_up && !soft_busy;
    end
  end

  // Address and data holding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held <= 1'b1;
      end else if (start_write) begin
        aw_held <= 1'b0;
      end
      if (w_fire) begin
        w_held <= 1'b1;
      end else if (start_write) begin
        w_held <= 1'b0;
      end
      if (ar_fire) begin
        ar_held <= 1'b1;
      end else if (start_read) begin
        ar_held <= 1'b0;
      end
      s_axil_awready <= !(aw_fire || (aw_held && !start_write));
      s_axil_wready  <= !(w_fire || (w_held && !start_write));
      s_axil_arready <= !(ar_fire || (ar_held && !start_read));
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      core_pending <= 1'b0;
      core_pending_write <= 1'b0;
      core_req_valid <= 1'b0;
      read_first <= 1'b1;
    end else begin
      core_req_valid <= 1'b0;
      if (start_read || start_write) begin
        read_first <= start_write;
      end

      if ((start_read || start_write) && start_core) begin
        core_req_valid <= 1'b1;
        core_pending <= 1'b1;
        core_pending_write <= start_write;
      end else if (core_pending && core_resp_valid) begin
        core_pending <= 1'b0;
      end

      if (start_write && !start_core) begin
        s_axil_bvalid <= 1'b1;
      end else if (core_pending && core_resp_valid && core_pending_write) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (start_read && !start_core) begin
        s_axil_rvalid <= 1'b1;
      end else if (core_pending && core_resp_valid && !core_pending_write) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((start_read || start_write) && start_core) begin
      core_req.write <= start_write;
      core_req.addr  <= start_addr;
      core_req.data  <= w_data;
      core_req.strb  <= w_strb;
    end
    if (start_read && start_local) begin
      s_axil_rdata <= local_read_data;
    end else if (start_read && start_dropped) begin
      s_axil_rdata <= '0;
    end else if (core_pending && core_resp_valid && !core_pending_write) begin
      s_axil_rdata <= core_resp_data;
    end
  end

  assign s_axil_bresp = AXI_RESP_OKAY;
  assign s_axil_rresp = AXI_RESP_OKAY;

  // Soft reset holds the core until the DMA front end has drained
  assign soft_busy = (soft_state != SOFT_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_state <= SOFT_IDLE;
      host_core_reset <= 1'b0;
      drain_count <= '0;
      core_up <= 1'b0;
    end else begin
      core_up <= core_rst_n;
      unique case (soft_state)
        SOFT_IDLE: begin
          if (soft_request) begin
            soft_state <= SOFT_ENTER;
            host_core_reset <= 1'b1;
          end
        end
        SOFT_ENTER: begin
          drain_count <= '0;
          if (!core_rst_n) begin
            soft_state <= SOFT_DRAIN;
          end
        end
        SOFT_DRAIN: begin
          if (!dma_host_idle) begin
            drain_count <= '0;
          end else if (drain_count == 3'(DRAIN_CYCLES - 1)) begin
            soft_state <= SOFT_LEAVE;
            host_core_reset <= 1'b0;
          end else begin
            drain_count <= drain_count + 1'b1;
          end
        end
        SOFT_LEAVE: begin
          if (core_up) begin
            soft_state <= SOFT_IDLE;
          end
        end
        default: soft_state <= SOFT_IDLE;
      endcase
    end
  end

endmodule
