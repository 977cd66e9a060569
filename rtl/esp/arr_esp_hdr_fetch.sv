// ESP job intake and header fetch. Each pinned hit reads its job parameters and issues one
// read of the packet's first bytes on the HDR stream (64 bytes outbound, 96 inbound). Up to
// PENDING jobs wait for their header beats at once, so the 200-cycle read latency overlaps.
// Jobs leave in hit order with the header bytes collected in wire order.
module arr_esp_hdr_fetch
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter int unsigned NUM_JOBS = NUM_JOBS_MAX,
    parameter int unsigned PENDING  = 16
) (
    input  logic                     clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     sched_esp_job_valid,
    input  logic         [JOB_W-1:0] sched_esp_job_id,
    input  esp_job_t                 sched_esp_job,
    input  logic                     sa_esp_hit_valid,
    output logic                     esp_sa_hit_ready,
    input  sa_hit_t                  sa_esp_hit,
    output logic                     esp_dma_hdr_cmd_valid,
    input  logic                     dma_esp_hdr_cmd_ready,
    output dma_cmd_t                 esp_dma_hdr_cmd,
    input  logic                     dma_esp_hdr_data_valid,
    output logic                     esp_dma_hdr_data_ready,
    input  dma_rd_beat_t             dma_esp_hdr_data,
    output logic                     fetch_parse_valid,
    input  logic                     parse_fetch_ready,
    output esp_fetched_t             fetch_parse_job
);

  localparam int unsigned JOB_ADDR_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING + 1);

  typedef struct packed {
    sa_hit_t  hit;
    esp_job_t params;
  } pending_t;

  // Input slices
  logic hit_valid_s0;
  logic hit_ready_s0;
  sa_hit_t hit_s0;
  logic beat_valid;
  logic beat_ready;
  // Byte counts, job and slot of header beats are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  dma_rd_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_reg_slice #(
      .T(sa_hit_t)
  ) hit_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sa_esp_hit_valid),
      .in_ready (esp_sa_hit_ready),
      .in_data  (sa_esp_hit),
      .out_valid(hit_valid_s0),
      .out_ready(hit_ready_s0),
      .out_data (hit_s0)
  );

  arr_reg_slice #(
      .T(dma_rd_beat_t)
  ) beat_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_esp_hdr_data_valid),
      .in_ready (esp_dma_hdr_data_ready),
      .in_data  (dma_esp_hdr_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // Job parameter RAM
  esp_job_t job_read_data;

  arr_ram_1r1w #(
      .WIDTH($bits(esp_job_t)),
      .DEPTH(NUM_JOBS)
  ) job_ram (
      .clk         (clk),
      .write_enable(sched_esp_job_valid),
      .write_addr  (JOB_ADDR_W'(sched_esp_job_id)),
      .write_data  (sched_esp_job),
      .read_enable (hit_valid_s0 && hit_ready_s0),
      .read_addr   (JOB_ADDR_W'(hit_s0.job)),
      .read_data   (job_read_data)
  );

  // Command stage
  logic hit_valid_s1;
  sa_hit_t hit_s1;
  logic advance_s1;
  logic cmd_in_ready;
  logic pending_in_ready;
  dma_cmd_t cmd_s1;
  logic [LEN_W-1:0] fetch_len_s1;

  assign advance_s1   = hit_valid_s1 && cmd_in_ready && pending_in_ready;
  assign hit_ready_s0 = !hit_valid_s1 || advance_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_s1 <= 1'b0;
    end else if (hit_ready_s0) begin
      hit_valid_s1 <= hit_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_s0 && hit_ready_s0) begin
      hit_s1 <= hit_s0;
    end
  end

  always_comb begin
    fetch_len_s1 = hit_s1.inbound ? LEN_W'(FETCH_BYTES) : LEN_W'(FETCH_OUT_BYTES);
    if (job_read_data.src_len < fetch_len_s1) begin
      fetch_len_s1 = job_read_data.src_len;
    end
    cmd_s1 = '0;
    cmd_s1.job = hit_s1.job;
    cmd_s1.sg_count = job_read_data.src_sg_count;
    cmd_s1.addr = job_read_data.src_addr;
    cmd_s1.length = fetch_len_s1;
  end

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid_s1 && pending_in_ready),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_s1),
      .out_valid(esp_dma_hdr_cmd_valid),
      .out_ready(dma_esp_hdr_cmd_ready),
      .out_data (esp_dma_hdr_cmd)
  );

  // Jobs waiting for header beats. The head is read only when its last beat arrives, so the
  // jobs wait in a RAM FIFO and the pending count holds back the command stage.
  logic pending_valid;
  logic pending_pop;
  logic pending_push;
  pending_t pending_head;
  logic [PENDING_COUNT_W-1:0] pending_count;
  // The RAM count is only seen by the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PENDING_COUNT_W-1:0] pending_ram_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending_in_ready = (pending_count != PENDING_COUNT_W'(PENDING));
  assign pending_push = hit_valid_s1 && cmd_in_ready && pending_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count <= '0;
    end else if (pending_push != pending_pop) begin
      pending_count <= pending_push ? pending_count + 1'b1 : pending_count - 1'b1;
    end
  end

  arr_ram_fifo #(
      .T    (pending_t),
      .DEPTH(PENDING)
  ) pending_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_push),
      .in_data  (pending_t'{hit: hit_s1, params: job_read_data}),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_head),
      .ram_count(pending_ram_count)
  );

  // Header collection
  logic [$clog2(FETCH_BEATS)-1:0] beat_index;
  logic [FETCH_BYTES*8-1:0] header_collect;
  logic error_collect;
  logic out_free;

  assign out_free = !fetch_parse_valid || parse_fetch_ready;
  assign beat_ready = pending_valid && out_free;
  assign pending_pop = beat_valid && beat_ready && beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      error_collect <= 1'b0;
      fetch_parse_valid <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) begin
        beat_index <= beat.last ? '0 : beat_index + 1'b1;
        error_collect <= beat.last ? 1'b0 : (error_collect || beat.error);
      end
      if (out_free) begin
        fetch_parse_valid <= pending_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      header_collect[AXI_DATA_W*beat_index+:AXI_DATA_W] <= beat.data;
    end
    if (pending_pop) begin
      fetch_parse_job.hit <= pending_head.hit;
      fetch_parse_job.params <= pending_head.params;
      fetch_parse_job.bus_error <= error_collect || beat.error;
      fetch_parse_job.header <= header_collect;
      fetch_parse_job.header[AXI_DATA_W*beat_index+:AXI_DATA_W] <= beat.data;
    end
  end

endmodule
