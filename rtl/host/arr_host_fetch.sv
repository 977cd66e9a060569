// Descriptor fetch: weighted ring selection, burst sizing and descriptor return
//
// We pick a ring, take a registered snapshot of its state, size the burst and
// then commit it, which reserves in-flight count, completion-queue entries and
// slots in the ring state and sends one DESC read. Commits are at least five
// cycles apart. Several reads may be outstanding, and their parameters wait in
// a FIFO until the data comes back in command order, two beats per descriptor.
module arr_host_fetch
  import arr_pkg::*;
  import arr_host_pkg::*;
#(
    parameter  int unsigned NUM_RINGS  = 64,
    localparam int unsigned RING_IDX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic           [ NUM_RINGS-1:0] ring_eligible,
    input  logic           [ NUM_RINGS-1:0] ring_can_fetch,
    output logic                            snap_valid,
    output logic           [    RING_W-1:0] snap_ring,
    input  logic                            snap_stall,
    input  ring_snapshot_t                  snapshot,
    input  logic           [INFLIGHT_W-1:0] shared_free,
    output logic                            issue_valid,
    output logic           [    RING_W-1:0] issue_ring,
    output logic           [   BURST_W-1:0] issue_count,

    output logic         host_dma_rd_cmd_valid,
    input  logic         dma_host_rd_cmd_ready,
    output dma_cmd_t     host_dma_rd_cmd,
    input  logic         dma_host_rd_data_valid,
    output logic         host_dma_rd_data_ready,
    // Descriptor beats are always full and carry no job or slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_beat_t dma_host_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        host_sched_desc_valid,
    input  logic        sched_host_desc_ready,
    output fetch_desc_t host_sched_desc,

    output logic       desc_error_valid,
    output err_event_t desc_error_event
);

  localparam int unsigned META_DEPTH = 8;
  localparam int unsigned DESC_DEPTH = 4;

  // Selection
  logic pipe_free;
  logic [NUM_RINGS-1:0] arb_request;
  logic [RING_IDX_W-1:0] arb_index;
  logic arb_valid;
  logic arb_held;
  logic [7:0] arb_held_credit;

  logic pick_valid;
  logic [RING_W-1:0] pick_ring;
  logic pick_held;
  logic [7:0] pick_held_credit;
  logic snap_stage_valid;
  logic [RING_W-1:0] snap_stage_ring;
  logic snap_stage_held;
  logic [7:0] snap_stage_held_credit;
  logic [7:0] snap_stage_credit;

  // Sizing
  logic [INDEX_W-1:0] pending;
  logic [INDEX_W:0] to_end;
  logic [INFLIGHT_W-1:0] limit_room;
  logic [INDEX_W-1:0] cq_free;
  logic [INFLIGHT_W-1:0] owned_free;
  logic [INFLIGHT_W:0] slot_free;
  logic [BURST_W-1:0] burst;

  logic size_valid;
  logic [RING_W-1:0] size_ring;
  logic [7:0] size_credit;
  logic [BURST_W-1:0] size_count;
  fetch_meta_t size_meta;

  // Commit
  logic command_free;
  logic commit_ready;
  logic commit;
  logic gap;

  // Return
  logic meta_in_ready;
  logic meta_valid;
  logic meta_pop;
  fetch_meta_t meta;

  logic data_accept;
  logic second_half;
  logic [1:0] burst_offset;
  logic [AXI_DATA_W-1:0] first_half_data;
  logic first_half_error;
  logic last_of_command;
  logic [INDEX_W:0] cq_sum;
  logic cq_wrapped;

  logic r1_valid;
  logic r1_error;
  desc_t r1_desc;
  logic [RING_W-1:0] r1_ring;
  logic [INDEX_W-1:0] r1_desc_index;
  logic r1_phase;
  logic [ADDR_W-1:0] r1_cq_base;
  logic [INDEX_W+3:0] r1_cq_offset;
  logic [ADDR_W-1:0] r1_desc_addr;
  logic [1:0] r1_burst_offset;

  fetch_desc_t r1_out;
  logic desc_in_ready;
  logic desc_out_valid;
  logic desc_out_ready;
  fetch_desc_t desc_out;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  function automatic logic [BURST_W-1:0] cap_burst(input logic [INDEX_W:0] value);
    return (value >= (INDEX_W + 1)'(MAX_BURST)) ? BURST_W'(MAX_BURST) : value[BURST_W-1:0];
  endfunction

  // Ring selection, one burst at a time
  assign pipe_free   = !pick_valid && !snap_stage_valid && !size_valid && !gap;
  assign arb_request = pipe_free ? ring_eligible : '0;

  arr_wrr_arb #(
      .N       (NUM_RINGS),
      .WEIGHT_W(8)
  ) arbiter (
      .clk              (clk),
      .rst_n            (rst_n),
      .request          (arb_request),
      // The index is enough, the one-hot grant is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .grant            (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index      (arb_index),
      .grant_valid      (arb_valid),
      .grant_held       (arb_held),
      .grant_held_credit(arb_held_credit),
      .advance          (commit),
      .advance_index    (size_ring[RING_IDX_W-1:0]),
      .advance_credit   (size_credit),
      .advance_count    (8'(size_count))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      snap_stage_valid <= 1'b0;
    end else begin
      // A stalled snapshot read is repeated in the next cycle
      pick_valid <= arb_valid || (pick_valid && snap_stall);
      snap_stage_valid <= pick_valid && !snap_stall;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_valid) begin
      pick_ring <= RING_W'(arb_index);
      pick_held <= arb_held;
      pick_held_credit <= arb_held_credit;
    end
    if (pick_valid) begin
      snap_stage_ring <= pick_ring;
      snap_stage_held <= pick_held;
      snap_stage_held_credit <= pick_held_credit;
    end
  end

  // A new holder's credit is its weight, which comes with the snapshot. A weight of 0
  // counts as 1.
  always_comb begin
    if (snap_stage_held) begin
      snap_stage_credit = snap_stage_held_credit;
    end else if (snapshot.weight == '0) begin
      snap_stage_credit = 8'd1;
    end else begin
      snap_stage_credit = snapshot.weight;
    end
  end

  assign snap_valid = pick_valid;
  assign snap_ring = pick_ring;

  // Smallest limit sets the burst
  assign pending = (snapshot.tail - snapshot.head) & snapshot.mask;
  assign to_end = {1'b0, snapshot.mask} - {1'b0, snapshot.head} + 1'b1;
  assign limit_room = (snapshot.limit > snapshot.in_flight) ? snapshot.limit - snapshot.in_flight : '0;
  assign cq_free = (snapshot.cq_head - snapshot.cq_alloc - 1'b1) & snapshot.cq_mask;
  assign owned_free = (snapshot.in_flight < INFLIGHT_W'(RING_OWNED_SLOTS)) ?
                      INFLIGHT_W'(RING_OWNED_SLOTS) - snapshot.in_flight : '0;
  assign slot_free = {1'b0, owned_free} + {1'b0, shared_free};

  always_comb begin
    burst = BURST_W'(MAX_BURST);
    if (cap_burst({1'b0, pending}) < burst) burst = cap_burst({1'b0, pending});
    if (cap_burst(to_end) < burst) burst = cap_burst(to_end);
    if (cap_burst((INDEX_W + 1)'(limit_room)) < burst)
      burst = cap_burst((INDEX_W + 1)'(limit_room));
    if (cap_burst({1'b0, cq_free}) < burst) burst = cap_burst({1'b0, cq_free});
    if (cap_burst((INDEX_W + 1)'(slot_free)) < burst) burst = cap_burst((INDEX_W + 1)'(slot_free));
    if (cap_burst((INDEX_W + 1)'(snap_stage_credit)) < burst) begin
      burst = cap_burst((INDEX_W + 1)'(snap_stage_credit));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid <= 1'b0;
      gap <= 1'b0;
    end else begin
      gap <= (snap_stage_valid && burst == '0) || (size_valid && commit_ready);
      if (snap_stage_valid && burst != '0) begin
        size_valid <= 1'b1;
      end else if (commit_ready) begin
        size_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap_stage_valid) begin
      size_ring <= snap_stage_ring;
      size_credit <= snap_stage_credit;
      size_count <= burst;
      size_meta.ring <= snap_stage_ring;
      size_meta.count <= burst;
      size_meta.desc_index <= snapshot.head;
      size_meta.mask <= snapshot.mask;
      size_meta.desc_addr <= {snapshot.base, 6'b0} + {(ADDR_W - INDEX_W - 6)'(0), snapshot.head, 6'b0};
      size_meta.cq_index <= snapshot.cq_alloc;
      size_meta.cq_mask <= snapshot.cq_mask;
      size_meta.cq_phase <= snapshot.cq_phase;
      size_meta.cq_base <= {snapshot.cq_base, 6'b0};
      size_meta.cq_addr <= {snapshot.cq_base, 6'b0} +
                           {(ADDR_W - INDEX_W - 4)'(0), snapshot.cq_alloc, 4'b0};
    end
  end

  // A ring stopped since the snapshot gets nothing. We wait for an empty
  // command register rather than use the DMA ready, because the commit fans
  // out to every ring's counters and must not start at an input.
  assign command_free = !host_dma_rd_cmd_valid;
  assign commit_ready = size_valid && command_free && meta_in_ready;
  assign commit = commit_ready && ring_can_fetch[size_ring[RING_IDX_W-1:0]];

  assign issue_valid = commit;
  assign issue_ring = size_ring;
  assign issue_count = size_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_dma_rd_cmd_valid <= 1'b0;
    end else if (commit) begin
      host_dma_rd_cmd_valid <= 1'b1;
    end else if (dma_host_rd_cmd_ready) begin
      host_dma_rd_cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      host_dma_rd_cmd.job <= '0;
      host_dma_rd_cmd.slot <= '0;
      host_dma_rd_cmd.sg_count <= '0;
      host_dma_rd_cmd.addr <= size_meta.desc_addr;
      host_dma_rd_cmd.offset <= '0;
      host_dma_rd_cmd.length <= LEN_W'(size_count) << 6;
    end
  end

  arr_fifo #(
      .T    (fetch_meta_t),
      .DEPTH(META_DEPTH)
  ) meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit),
      .in_ready (meta_in_ready),
      .in_data  (size_meta),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Descriptor assembly from two beats
  assign data_accept = dma_host_rd_data_valid && host_dma_rd_data_ready;
  assign last_of_command = (3'(burst_offset) == meta.count - 1'b1);
  assign meta_pop = data_accept && second_half && last_of_command;
  assign cq_sum = {1'b0, meta.cq_index} + (INDEX_W + 1)'(burst_offset);
  assign cq_wrapped = (cq_sum > {1'b0, meta.cq_mask});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half <= 1'b0;
      burst_offset <= '0;
      r1_valid <= 1'b0;
      host_dma_rd_data_ready <= 1'b0;
    end else begin
      r1_valid <= data_accept && second_half;
      if (data_accept) begin
        second_half <= !second_half;
        if (second_half) begin
          burst_offset <= last_of_command ? '0 : burst_offset + 1'b1;
        end
      end
      host_dma_rd_data_ready <= (32'(desc_count) + 32'(r1_valid) + 32'(data_accept && second_half))
                                <= DESC_DEPTH - 2;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept && !second_half) begin
      first_half_data  <= dma_host_rd_data.data;
      first_half_error <= dma_host_rd_data.error;
    end
    if (data_accept && second_half) begin
      r1_error <= first_half_error || dma_host_rd_data.error;
      r1_desc <= (first_half_error || dma_host_rd_data.error) ?
                 '0 : {dma_host_rd_data.data, first_half_data};
      r1_ring <= meta.ring;
      r1_desc_index <= (meta.desc_index + INDEX_W'(burst_offset)) & meta.mask;
      r1_phase <= meta.cq_phase ^ cq_wrapped;
      r1_cq_base <= cq_wrapped ? meta.cq_base : meta.cq_addr;
      r1_cq_offset <= cq_wrapped ? {cq_sum[INDEX_W-1:0] & meta.cq_mask, 4'b0} :
                                   {(INDEX_W - 2)'(0), burst_offset, 4'b0};
      r1_desc_addr <= meta.desc_addr;
      r1_burst_offset <= burst_offset;
    end
  end

  always_comb begin
    r1_out.fetch_error = r1_error;
    r1_out.desc = r1_desc;
    r1_out.ring = r1_ring;
    r1_out.desc_index = r1_desc_index;
    r1_out.cq_addr = r1_cq_base + ADDR_W'(r1_cq_offset);
    r1_out.cq_phase = r1_phase;
  end

  // Poisoned descriptors still go to the scheduler, as all zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_error_valid <= 1'b0;
    end else begin
      desc_error_valid <= r1_valid && r1_error;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid && r1_error) begin
      desc_error_event.unit <= UNIT_DMA;
      desc_error_event.code <= ST_BUS_ERROR;
      desc_error_event.ring <= r1_ring;
      desc_error_event.job  <= '0;
      desc_error_event.addr <= r1_desc_addr + {(ADDR_W - 8)'(0), r1_burst_offset, 6'b0};
    end
  end

  arr_fifo #(
      .T    (fetch_desc_t),
      .DEPTH(DESC_DEPTH)
  ) desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r1_valid),
      .in_ready (desc_in_ready),
      .in_data  (r1_out),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // Output register towards the scheduler
  assign desc_out_ready = !host_sched_desc_valid || sched_host_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sched_desc_valid <= 1'b0;
    end else if (desc_out_ready) begin
      host_sched_desc_valid <= desc_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_out_ready && desc_out_valid) begin
      host_sched_desc <= desc_out;
    end
  end

endmodule
