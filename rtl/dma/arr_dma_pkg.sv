// DMA-internal burst, routing and buffer formats
package arr_dma_pkg;
  import arr_pkg::*;

  // Sizes
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned BURST_BYTES_W = 10;
  localparam int unsigned BEAT_LANE_W = 5;
  localparam int unsigned BURST_BEAT_W = 4;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BURST_MAX_BYTES = AXI_MAX_BEATS * BEAT_BYTES;
  localparam int unsigned OUTSTANDING_W = 6;
  localparam int unsigned CONTROL_CAP = 2;
  localparam int unsigned SA_CAP = 8;
  localparam int unsigned CQ_CAP = 8;
  localparam int unsigned DESC_CAP = 6;
  localparam int unsigned HDR_CAP = 6;
  localparam int unsigned BULK_CAP = 16;
  localparam int unsigned PKA_CAP = 4;

  // Bulk streams share what the control streams' own slots leave of the 32 reads and 32
  // writes, so a control stream always finds a slot. The PKA's cap matches its 64-beat read
  // buffer, so a key record read leaves the lanes at least 22 of their 26 reads. DESC and
  // HDR need several reads in flight, because each job costs one read on both and the
  // memory latency is 200 cycles, while the weighted fetch of many rings often reads a
  // single descriptor per burst. They own CONTROL_CAP reads each and borrow the rest from
  // the bulk share. Reserving all of them would leave the lanes 18 reads, which cannot
  // cover the latency with the short bursts of SG segments.
  // A CQ write waits in the W order behind the lane bursts already granted (about 140
  // cycles at target 1 load), so CQ gets as many writes as the completion writer keeps in
  // flight. With two, records fell behind the jobs and queued up at the end of a run.
  // The SA stream may have SA_CAP bursts out, so the record reads of all eight miss
  // entries overlap, but only its first CONTROL_CAP are its own. The rest borrow from
  // the bulk share, which keeps the totals at 32 while the lanes keep their share
  // whenever the SA cache is not missing. The SA cache's open marks have an AXI ID of
  // their own (MARK), so they never wait for write-back responses, and MARK shares the
  // SA stream's writes.
  localparam int unsigned READ_BULK_LIMIT = 32 - 3 * CONTROL_CAP;
  localparam int unsigned WRITE_BULK_LIMIT = 32 - 2 * CONTROL_CAP - CQ_CAP;
  localparam int unsigned WRITE_ORDER_DEPTH = 32;
  localparam int unsigned RESP_DEPTH = 4;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned STREAM_W = 4;

  // One AXI burst, or a phantom burst that only pads or consumes stream bytes
  typedef struct packed {
    logic [ADDR_W-1:0]        addr;
    logic [BURST_BEAT_W-1:0]  beats_m1;
    logic [BURST_BYTES_W-1:0] bytes;
    logic                     phantom;
    logic                     error;
    logic                     cmd_last;
    logic [SEQ_W-1:0]         seq;
    logic [JOB_W-1:0]         job;
    logic [DMA_CONTEXT_W-1:0] slot;
  } dma_burst_t;

  // Where the R beats of one read burst go
  typedef enum logic [1:0] {
    ROUTE_DATA  = 2'd0,
    ROUTE_RD_SG = 2'd1,
    ROUTE_WR_SG = 2'd2
  } route_e;

  typedef struct packed {
    route_e            route;
    logic [SEQ_W-1:0]  seq;
    logic [JOB_W-1:0]  job;
    logic [ADDR_W-1:0] addr;
  } dma_route_t;

  // Expected write response, or a virtual one for a burst that was never issued
  typedef struct packed {
    logic                     issued;
    logic                     error;
    logic                     cmd_last;
    logic [SEQ_W-1:0]         seq;
    logic [JOB_W-1:0]         job;
    logic [DMA_CONTEXT_W-1:0] slot;
    logic [ADDR_W-1:0]        addr;
  } dma_bexp_t;

  typedef enum logic [1:0] {
    WRITE_ISSUE   = 2'd0,
    WRITE_DISCARD = 2'd1,
    WRITE_SKIP    = 2'd2
  } write_kind_e;

  typedef struct packed {
    logic [STREAM_W-1:0]     stream;
    logic [BURST_BEAT_W-1:0] beats_m1;
    logic                    discard;
  } dma_worder_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } dma_wbuf_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
  } dma_rbuf_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [ADDR_W-1:0] addr;
  } dma_err_t;

  // Stream roles
  function automatic bit stream_reads(stream_e stream);
    return stream inside {STREAM_DESC, STREAM_HDR, STREAM_SA, STREAM_LANE0,
                                     STREAM_LANE1, STREAM_LANE2, STREAM_LANE3, STREAM_PKA};
  endfunction

  function automatic bit stream_writes(stream_e stream);
    return stream inside {STREAM_SA, STREAM_LANE0, STREAM_LANE1, STREAM_LANE2, STREAM_LANE3,
                                     STREAM_PKA, STREAM_CQ, STREAM_MSG, STREAM_DRBG, STREAM_MARK};
  endfunction

  function automatic bit stream_sg(stream_e stream);
    return stream inside {STREAM_HDR, STREAM_LANE0, STREAM_LANE1, STREAM_LANE2, STREAM_LANE3};
  endfunction

  function automatic bit stream_bulk(stream_e stream);
    return stream inside {STREAM_LANE0, STREAM_LANE1, STREAM_LANE2, STREAM_LANE3, STREAM_PKA,
                          STREAM_DRBG};
  endfunction

  function automatic int unsigned stream_cap(stream_e stream);
    if (stream == STREAM_DESC) return DESC_CAP;
    if (stream == STREAM_HDR) return HDR_CAP;
    if (stream == STREAM_PKA) return PKA_CAP;
    if (stream == STREAM_CQ) return CQ_CAP;
    if (stream == STREAM_SA || stream == STREAM_MARK) return SA_CAP;
    return stream_bulk(stream) ? BULK_CAP : CONTROL_CAP;
  endfunction

  function automatic int unsigned read_buffer_depth(stream_e stream);
    if (stream inside {STREAM_LANE0, STREAM_LANE1, STREAM_LANE2, STREAM_LANE3}) return 256;
    if (stream == STREAM_PKA) return 64;
    // Eight GCM records of 11 beats, or eight HMAC record heads
    if (stream == STREAM_SA) return 128;
    return 32;
  endfunction

  function automatic int unsigned write_buffer_depth(stream_e stream);
    if (stream inside {STREAM_LANE0, STREAM_LANE1, STREAM_LANE2, STREAM_LANE3}) return 64;
    return 32;
  endfunction

  // Byte rotations of a beat, one 2:1 mux level per bit of the amount. Written as a pair of
  // shifts, each rotation came out as two barrel shifters and an OR.
  function automatic logic [AXI_DATA_W-1:0] rotate_bytes_up(input logic [AXI_DATA_W-1:0] data,
                                                            input logic [BEAT_LANE_W-1:0] amount);
    logic [AXI_DATA_W-1:0] result;
    result = data;
    for (int level = 0; level < BEAT_LANE_W; level++) begin
      if (amount[level]) begin
        result = (result << (8 << level)) | (result >> (AXI_DATA_W - (8 << level)));
      end
    end
    return result;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rotate_bytes_down(input logic [AXI_DATA_W-1:0] data,
                                                              input logic [BEAT_LANE_W-1:0] amount);
    logic [AXI_DATA_W-1:0] result;
    result = data;
    for (int level = 0; level < BEAT_LANE_W; level++) begin
      if (amount[level]) begin
        result = (result >> (8 << level)) | (result << (AXI_DATA_W - (8 << level)));
      end
    end
    return result;
  endfunction

endpackage
