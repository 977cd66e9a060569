// Types shared by the host interface submodules
package arr_host_pkg;

  import arr_pkg::*;

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned INFLIGHT_W = JOB_W + 1;
  localparam int unsigned BURST_W = 3;
  localparam int unsigned MAX_BURST = 4;
  localparam int unsigned RING_ADDR_W = ADDR_W - 6;
  localparam int unsigned REG_OFFSET_W = 7;

  // Error sources behind the four unit inputs
  localparam int unsigned ERR_SRC_DESC_READ = NUM_ERR_SRC;
  localparam int unsigned ERR_SRC_CQ_WRITE = NUM_ERR_SRC + 1;
  localparam int unsigned ERR_SRC_MSG_WRITE = NUM_ERR_SRC + 2;
  localparam int unsigned ERR_SOURCES = NUM_ERR_SRC + 3;

  // One ring's fetch state, muxed out for the fetch pipeline
  typedef struct packed {
    logic [RING_ADDR_W-1:0] base;
    logic [INDEX_W-1:0]     head;
    logic [INDEX_W-1:0]     tail;
    logic [INDEX_W-1:0]     mask;
    logic [RING_ADDR_W-1:0] cq_base;
    logic [INDEX_W-1:0]     cq_mask;
    logic [INDEX_W-1:0]     cq_head;
    logic [INDEX_W-1:0]     cq_alloc;
    logic                   cq_phase;
    logic [INFLIGHT_W-1:0]  in_flight;
    logic [INFLIGHT_W-1:0]  limit;
    logic [7:0]             weight;
  } ring_snapshot_t;

  // One outstanding descriptor read
  typedef struct packed {
    logic [RING_W-1:0]  ring;
    logic [BURST_W-1:0] count;
    logic [INDEX_W-1:0] desc_index;
    logic [INDEX_W-1:0] mask;
    logic [ADDR_W-1:0]  desc_addr;
    logic [INDEX_W-1:0] cq_index;
    logic [INDEX_W-1:0] cq_mask;
    logic               cq_phase;
    logic [ADDR_W-1:0]  cq_base;
    logic [ADDR_W-1:0]  cq_addr;
  } fetch_meta_t;

  // Core register request from the register port
  typedef struct packed {
    logic                   write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] data;
    logic [3:0]             strb;
  } reg_req_t;

  // DRBG registers, a window of their own in the global space
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_BASE = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_CMD = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_STATUS = 16'h0404;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_RCT_CUTOFF = 16'h0408;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_APT_CUTOFF = 16'h040C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_RESEED_INTERVAL = 16'h0410;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRBG_EXTRA = 16'h0420;
  localparam int unsigned DRBG_WINDOW_WORDS = 16;
  localparam int unsigned DRBG_EXTRA_WORDS = 8;

  // REG_DRBG_CMD bits (write one to start)
  localparam int unsigned DRBG_CMD_INSTANTIATE_BIT = 0;
  localparam int unsigned DRBG_CMD_RESEED_BIT = 1;
  localparam int unsigned DRBG_CMD_UNINSTANTIATE_BIT = 2;
  localparam int unsigned DRBG_CMD_EXTRA_BIT = 8;

  // REG_DRBG_STATUS bits
  localparam int unsigned DRBG_STATUS_INSTANTIATED = 0;
  localparam int unsigned DRBG_STATUS_HEALTH_FAILED = 1;
  localparam int unsigned DRBG_STATUS_BUSY = 2;

  // Ring and queue sizes are clamped to 2..16
  function automatic logic [INDEX_W-1:0] size_mask(input logic [4:0] size);
    logic [4:0] clamped;
    clamped = (size < 5'd2) ? 5'd2 : ((size > 5'd16) ? 5'd16 : size);
    return INDEX_W'((17'd1 << clamped) - 17'd1);
  endfunction

endpackage
