// State of one ring that the fetch arbiter, the slot accounting and the interrupt timers
// look at in every cycle: pointers, sizes and limit, in-flight count, command state and
// interrupt coalescing. arr_host_rings decodes each event for its ring and keeps what is
// read one ring at a time in RAMs, so every instance is the same small module.
module arr_host_ring
  import arr_pkg::*;
  import arr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    write_valid,
    input logic [REG_OFFSET_W-1:0] write_offset,
    // Each register takes only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ AXIL_DATA_W-1:0] write_data,
    input logic [ AXIL_DATA_W-1:0] write_bits,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                  issue_valid,
    input logic [   BURST_W-1:0] issue_count,
    input logic                  retire_valid,
    input logic [           2:0] retire_count,
    input logic                  retire_cq_error,
    input logic                  retire_dropped,
    input logic                  retire_fire,
    input logic [          31:0] retire_timer,
    input logic                  slot_valid,
    input logic                  slot_release,
    input logic                  clear,
    input logic                  irq_take,
    input logic [INFLIGHT_W-1:0] shared_free,

    output logic                            can_fetch,
    output logic                            eligible,
    output logic                            reset_ready,
    output logic signed    [           3:0] shared_delta,
    output ring_snapshot_t                  view,
    output logic           [           4:0] size,
    output logic           [           4:0] cq_size,
    output logic           [INFLIGHT_W-1:0] limit,
    output logic           [INFLIGHT_W-1:0] in_flight,
    output logic           [   INDEX_W-1:0] cq_mask,
    output logic                            started,
    output logic                            reset_busy,
    output logic                            halted,
    output logic                            error_valid,
    output logic                            cq_tail_zero,
    output logic                            irq_enable,
    output logic                            irq_count_zero,
    output logic                            irq_timer_hit,
    output logic                            irq_pending
);

  localparam logic [INFLIGHT_W-1:0] MAX_LIMIT = INFLIGHT_W'(NUM_JOBS_MAX);

  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W-1:0] cq_head;
  logic [INDEX_W-1:0] cq_alloc;
  logic cq_phase;
  logic [INDEX_W-1:0] mask;
  logic [INFLIGHT_W-1:0] limit_effective;
  logic [31:0] irq_left;
  logic irq_timed;

  logic cfg_writable;
  logic command;
  logic slot_hold;
  logic slot_free;
  logic retire_delivered;
  logic [BURST_W-1:0] issued;
  logic [BURST_W-1:0] retired;
  logic [INFLIGHT_W-1:0] in_flight_next;
  logic [INFLIGHT_W-1:0] shared_now;
  logic [INFLIGHT_W-1:0] shared_next;
  logic [INDEX_W:0] alloc_sum;
  logic irq_fire;

  assign mask = size_mask(size);
  assign cq_mask = size_mask(cq_size);
  assign limit_effective = (limit == '0) ? INFLIGHT_W'(1) : ((limit > MAX_LIMIT) ? MAX_LIMIT : limit);

  assign slot_hold = slot_valid && !slot_release;
  assign slot_free = slot_valid && slot_release;
  assign retire_delivered = retire_valid && !retire_cq_error && !retire_dropped;
  assign cfg_writable = !started && (in_flight == '0);
  assign command = write_valid && (write_offset == RING_CMD) && !reset_busy;

  // In-flight and shared slot use
  assign issued = issue_valid ? issue_count : '0;
  assign retired = retire_valid ? retire_count : '0;
  assign in_flight_next = in_flight + INFLIGHT_W'(issued) - INFLIGHT_W'(retired) +
                          INFLIGHT_W'(slot_hold) - INFLIGHT_W'(slot_free);
  assign shared_now = (in_flight > INFLIGHT_W'(RING_OWNED_SLOTS)) ?
                      in_flight - INFLIGHT_W'(RING_OWNED_SLOTS) : '0;
  assign shared_next = (in_flight_next > INFLIGHT_W'(RING_OWNED_SLOTS)) ?
                       in_flight_next - INFLIGHT_W'(RING_OWNED_SLOTS) : '0;
  assign shared_delta = 4'(shared_next - shared_now);

  assign alloc_sum = {1'b0, cq_alloc} + (INDEX_W + 1)'(issued);

  // The count only grows at a retire, where the retire path decides
  assign irq_fire = retire_delivered ? retire_fire : (irq_enable && irq_timer_hit);

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size <= '0;
      cq_size <= '0;
      limit <= INFLIGHT_W'(INFLIGHT_LIMIT_DEFAULT);
      irq_enable <= 1'b0;
    end else if (write_valid) begin
      unique case (write_offset)
        RING_SIZE: if (cfg_writable) size <= write_data[4:0];
        RING_CQ_SIZE: if (cfg_writable) cq_size <= write_data[4:0];
        RING_CFG: limit <= write_data[16+:INFLIGHT_W];
        RING_IRQ_CFG: irq_enable <= write_data[31];
        default: ;
      endcase
    end
  end

  // Pointers, commands and error state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      cq_head <= '0;
      cq_tail_zero <= 1'b1;
      cq_alloc <= '0;
      cq_phase <= 1'b1;
      in_flight <= '0;
      started <= 1'b0;
      reset_busy <= 1'b0;
      halted <= 1'b0;
      error_valid <= 1'b0;
      reset_ready <= 1'b0;
    end else begin
      if (write_valid && write_offset == RING_TAIL) begin
        tail <= write_data[INDEX_W-1:0] & mask;
      end
      if (write_valid && write_offset == RING_CQ_HEAD) begin
        cq_head <= write_data[INDEX_W-1:0] & cq_mask;
      end

      if (issue_valid) begin
        head <= (head + INDEX_W'(issue_count)) & mask;
        cq_alloc <= alloc_sum[INDEX_W-1:0] & cq_mask;
        if (alloc_sum > {1'b0, cq_mask}) begin
          cq_phase <= !cq_phase;
        end
      end
      if (issue_valid || retire_valid || slot_valid) begin
        in_flight <= in_flight_next;
      end

      if (retire_delivered) begin
        cq_tail_zero <= 1'b0;
      end
      if (retire_valid && retire_cq_error) begin
        halted <= 1'b1;
        error_valid <= 1'b1;
      end

      if (command && write_bits[RING_CMD_RESET]) begin
        started <= 1'b0;
        reset_busy <= 1'b1;
      end else if (command && write_bits[RING_CMD_STOP]) begin
        started <= 1'b0;
      end else if (command && write_bits[RING_CMD_START]) begin
        started <= 1'b1;
      end

      // Nothing else can touch the ring in the cycle its reset completes
      reset_ready <= reset_busy && (in_flight == '0) && !clear;
      if (clear) begin
        reset_busy <= 1'b0;
        head <= '0;
        tail <= '0;
        cq_head <= '0;
        cq_tail_zero <= 1'b1;
        cq_alloc <= '0;
        cq_phase <= 1'b1;
        halted <= 1'b0;
        error_valid <= 1'b0;
      end
    end
  end

  // Interrupt coalescing. The timer is loaded with IRQ_TIMER when the first record is
  // counted and runs down from there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_count_zero <= 1'b1;
      irq_left <= '0;
      irq_timed <= 1'b0;
      irq_timer_hit <= 1'b0;
      irq_pending <= 1'b0;
    end else if (clear || !irq_enable) begin
      irq_count_zero <= 1'b1;
      irq_timer_hit  <= 1'b0;
      if (clear || irq_take) begin
        irq_pending <= 1'b0;
      end
    end else if (irq_fire) begin
      irq_count_zero <= 1'b1;
      irq_timer_hit <= 1'b0;
      irq_pending <= 1'b1;
    end else begin
      if (retire_delivered) begin
        irq_count_zero <= irq_count_zero && (retire_count == '0);
      end
      if (irq_count_zero) begin
        if (retire_delivered) begin
          irq_left  <= retire_timer;
          irq_timed <= (retire_timer != '0);
        end
      end else if (irq_left != '0) begin
        irq_left <= irq_left - 1'b1;
      end
      irq_timer_hit <= !irq_count_zero && irq_timed && (irq_left == '0);
      if (irq_take) begin
        irq_pending <= 1'b0;
      end
    end
  end

  // Eligibility for the fetch arbiter
  assign can_fetch = started && !halted && !reset_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible <= 1'b0;
    end else begin
      eligible <= can_fetch && (tail != head) && (in_flight < limit_effective) &&
                  (((cq_alloc + 1'b1) & cq_mask) != cq_head) &&
                  ((in_flight < INFLIGHT_W'(RING_OWNED_SLOTS)) || (shared_free != '0));
    end
  end

  // Snapshot view, the bases and weight come from the RAM
  always_comb begin
    view = '0;
    view.head = head;
    view.tail = tail;
    view.mask = mask;
    view.cq_mask = cq_mask;
    view.cq_head = cq_head;
    view.cq_alloc = cq_alloc;
    view.cq_phase = cq_phase;
    view.in_flight = in_flight;
    view.limit = limit_effective;
  end

endmodule
