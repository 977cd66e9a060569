// Ring and completion-queue state for every ring
//
// Each ring keeps its pointers, in-flight count, command state and interrupt
// coalescing in its own flops, and each update is decoded locally from the
// ring number of the event, so nothing here needs a wide search. The fetch
// pipeline reads one ring at a time through a registered snapshot and commits
// its burst back through the issue port.
module arr_host_rings
  import arr_pkg::*;
  import arr_host_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS = 256,
    localparam int unsigned RING_IDX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1,
    localparam int unsigned SHARED_SLOTS = NUM_JOBS - RING_OWNED_SLOTS * NUM_RINGS
) (
    input logic clk,
    input logic rst_n,

    input  logic                    reg_write_valid,
    input  logic [      RING_W-1:0] reg_write_ring,
    input  logic [REG_OFFSET_W-1:0] reg_write_offset,
    input  logic [ AXIL_DATA_W-1:0] reg_write_data,
    input  logic [ AXIL_DATA_W-1:0] reg_write_bits,
    // Ring numbers above NUM_RINGS never reach the read ports, so a build with
    // fewer rings leaves their top bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      RING_W-1:0] reg_read_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [REG_OFFSET_W-1:0] reg_read_offset,
    output logic [ AXIL_DATA_W-1:0] reg_read_data,

    output logic           [ NUM_RINGS-1:0]      ring_eligible,
    output logic           [ NUM_RINGS-1:0]      ring_can_fetch,
    output logic           [ NUM_RINGS-1:0][7:0] ring_weight,
    input  logic                                 snap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [    RING_W-1:0]      snap_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output ring_snapshot_t                       snapshot,
    output logic           [INFLIGHT_W-1:0]      shared_free,
    input  logic                                 issue_valid,
    input  logic           [    RING_W-1:0]      issue_ring,
    input  logic           [   BURST_W-1:0]      issue_count,

    input  logic       sched_host_retire_valid,
    input  retire_t    sched_host_retire,
    output logic       cq_error_valid,
    output err_event_t cq_error_event,

    output logic              host_sched_ring_clear_valid,
    output logic [RING_W-1:0] host_sched_ring_clear_ring,

    input logic              sched_host_slot_valid,
    input logic [RING_W-1:0] sched_host_slot_ring,
    input logic              sched_host_slot_release,

    output logic [NUM_RINGS-1:0] irq_pending,
    input  logic                 irq_take_valid,
    input  logic [   RING_W-1:0] irq_take_ring,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   RING_W-1:0] msg_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   ADDR_W-1:0] msg_irq_addr,
    output logic [         31:0] msg_irq_data
);

  localparam logic [INFLIGHT_W-1:0] MAX_LIMIT = INFLIGHT_W'(NUM_JOBS_MAX);

  // Configuration
  logic [RING_ADDR_W-1:0] base[NUM_RINGS];
  logic [4:0] size[NUM_RINGS];
  logic [RING_ADDR_W-1:0] cq_base[NUM_RINGS];
  logic [4:0] cq_size[NUM_RINGS];
  logic [INFLIGHT_W-1:0] limit[NUM_RINGS];
  logic [7:0] weight_store[NUM_RINGS];
  logic [ADDR_W-1:0] irq_addr[NUM_RINGS];
  logic [31:0] irq_data[NUM_RINGS];
  logic [7:0] irq_threshold[NUM_RINGS];
  logic [NUM_RINGS-1:0] irq_enable;
  logic [31:0] irq_timer[NUM_RINGS];

  // Pointers and state
  logic [INDEX_W-1:0] head[NUM_RINGS];
  logic [INDEX_W-1:0] tail[NUM_RINGS];
  logic [INDEX_W-1:0] cq_head[NUM_RINGS];
  logic [INDEX_W-1:0] cq_tail[NUM_RINGS];
  logic [INDEX_W-1:0] cq_alloc[NUM_RINGS];
  logic [NUM_RINGS-1:0] cq_phase;
  logic [INFLIGHT_W-1:0] in_flight[NUM_RINGS];
  logic [NUM_RINGS-1:0] started;
  logic [NUM_RINGS-1:0] reset_busy;
  logic [NUM_RINGS-1:0] halted;
  logic [NUM_RINGS-1:0] error_valid;
  logic [INDEX_W-1:0] error_index[NUM_RINGS];
  logic [8:0] irq_count[NUM_RINGS];
  logic [31:0] irq_elapsed[NUM_RINGS];
  logic [NUM_RINGS-1:0] irq_timer_hit;

  // Per-ring derived values
  logic [INDEX_W-1:0] mask[NUM_RINGS];
  logic [INDEX_W-1:0] cq_mask[NUM_RINGS];
  logic [INFLIGHT_W-1:0] limit_effective[NUM_RINGS];
  logic signed [3:0] shared_delta[NUM_RINGS];
  logic [AXIL_DATA_W-1:0] read_word[NUM_RINGS];
  ring_snapshot_t ring_view[NUM_RINGS];

  // Retire and slot accounting
  logic retire_valid_s1;
  retire_t retire_s1;
  logic [INFLIGHT_W-1:0] shared_used;
  logic signed [3:0] shared_delta_issue;
  logic signed [3:0] shared_delta_retire;
  logic signed [3:0] shared_delta_slot;
  logic slot_valid_s1;
  logic [RING_W-1:0] slot_ring_s1;
  logic slot_release_s1;

  // Ring reset completion
  logic [NUM_RINGS-1:0] reset_ready;
  logic [NUM_RINGS-1:0] clear_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_s1 <= 1'b0;
    end else begin
      retire_valid_s1 <= sched_host_retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_host_retire_valid) begin
      retire_s1 <= sched_host_retire;
    end
  end

  // A job timed out by the engine watchdog retires its record but keeps its slot until its
  // engine lets go, so it is added back to its ring's in-flight count until then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s1 <= 1'b0;
    end else begin
      slot_valid_s1 <= sched_host_slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_host_slot_valid) begin
      slot_ring_s1 <= sched_host_slot_ring;
      slot_release_s1 <= sched_host_slot_release;
    end
  end

  assign clear_pick = reset_ready & ~(reset_ready - 1'b1);

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic write_here;
    logic issue_here;
    logic retire_here;
    logic slot_here;
    logic slot_hold;
    logic slot_release;
    logic retire_delivered;
    logic cfg_writable;
    logic command_start;
    logic command_stop;
    logic command_reset;
    logic [BURST_W-1:0] issued;
    logic [BURST_W-1:0] retired;
    logic [INFLIGHT_W-1:0] in_flight_next;
    logic [INFLIGHT_W-1:0] shared_now;
    logic [INFLIGHT_W-1:0] shared_next;
    logic [INDEX_W:0] alloc_sum;
    logic [8:0] irq_threshold_effective;
    logic [8:0] irq_count_sum;
    logic irq_fire;

    assign mask[r] = size_mask(size[r]);
    assign cq_mask[r] = size_mask(cq_size[r]);
    assign limit_effective[r] = (limit[r] == '0) ? INFLIGHT_W'(1) :
                                ((limit[r] > MAX_LIMIT) ? MAX_LIMIT : limit[r]);
    assign ring_weight[r] = weight_store[r];

    assign write_here = reg_write_valid && (reg_write_ring == RING_W'(r));
    assign issue_here = issue_valid && (issue_ring == RING_W'(r));
    assign retire_here = retire_valid_s1 && (retire_s1.ring == RING_W'(r));
    assign slot_here = slot_valid_s1 && (slot_ring_s1 == RING_W'(r));
    assign slot_hold = slot_here && !slot_release_s1;
    assign slot_release = slot_here && slot_release_s1;
    assign retire_delivered = retire_here && !retire_s1.cq_error && !retire_s1.dropped;
    assign cfg_writable = !started[r] && (in_flight[r] == '0);

    assign command_reset = write_here && (reg_write_offset == RING_CMD) && !reset_busy[r] &&
                           reg_write_bits[RING_CMD_RESET];
    assign command_stop = write_here && (reg_write_offset == RING_CMD) && !reset_busy[r] &&
                          reg_write_bits[RING_CMD_STOP];
    assign command_start = write_here && (reg_write_offset == RING_CMD) && !reset_busy[r] &&
                           reg_write_bits[RING_CMD_START];

    // In-flight and shared slot use
    assign issued = issue_here ? issue_count : '0;
    assign retired = retire_here ? retire_s1.count : '0;
    assign in_flight_next = in_flight[r] + INFLIGHT_W'(issued) - INFLIGHT_W'(retired) +
                            INFLIGHT_W'(slot_hold) - INFLIGHT_W'(slot_release);
    assign shared_now = (in_flight[r] > INFLIGHT_W'(RING_OWNED_SLOTS)) ?
                        in_flight[r] - INFLIGHT_W'(RING_OWNED_SLOTS) : '0;
    assign shared_next = (in_flight_next > INFLIGHT_W'(RING_OWNED_SLOTS)) ?
                         in_flight_next - INFLIGHT_W'(RING_OWNED_SLOTS) : '0;
    assign shared_delta[r] = 4'(shared_next - shared_now);

    assign alloc_sum = {1'b0, cq_alloc[r]} + (INDEX_W + 1)'(issued);

    // Coalescing by count and timer
    assign irq_threshold_effective = (irq_threshold[r] == '0) ? 9'd1 : {1'b0, irq_threshold[r]};
    assign irq_count_sum = irq_count[r] + (retire_delivered ? 9'(retire_s1.count) : 9'd0);
    assign irq_fire = irq_enable[r] &&
                      ((irq_count_sum >= irq_threshold_effective) || irq_timer_hit[r]);

    // Configuration registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base[r] <= '0;
        size[r] <= '0;
        cq_base[r] <= '0;
        cq_size[r] <= '0;
        limit[r] <= INFLIGHT_W'(INFLIGHT_LIMIT_DEFAULT);
        weight_store[r] <= '0;
        irq_addr[r] <= '0;
        irq_data[r] <= '0;
        irq_threshold[r] <= 8'(IRQ_COUNT_DEFAULT);
        irq_enable[r] <= 1'b0;
        irq_timer[r] <= '0;
      end else if (write_here) begin
        unique case (reg_write_offset)
          RING_BASE_LO: if (cfg_writable) base[r][25:0] <= reg_write_data[31:6];
          RING_BASE_HI: if (cfg_writable) base[r][RING_ADDR_W-1:26] <= reg_write_data;
          RING_SIZE: if (cfg_writable) size[r] <= reg_write_data[4:0];
          RING_CQ_BASE_LO: if (cfg_writable) cq_base[r][25:0] <= reg_write_data[31:6];
          RING_CQ_BASE_HI: if (cfg_writable) cq_base[r][RING_ADDR_W-1:26] <= reg_write_data;
          RING_CQ_SIZE: if (cfg_writable) cq_size[r] <= reg_write_data[4:0];
          RING_CFG: begin
            weight_store[r] <= reg_write_data[7:0];
            limit[r] <= reg_write_data[16+:INFLIGHT_W];
          end
          RING_IRQ_ADDR_LO: irq_addr[r][31:0] <= reg_write_data;
          RING_IRQ_ADDR_HI: irq_addr[r][ADDR_W-1:32] <= reg_write_data;
          RING_IRQ_DATA: irq_data[r] <= reg_write_data;
          RING_IRQ_CFG: begin
            irq_threshold[r] <= reg_write_data[7:0];
            irq_enable[r] <= reg_write_data[31];
          end
          RING_IRQ_TIMER: irq_timer[r] <= reg_write_data;
          default: ;
        endcase
      end
    end

    // Pointers, commands and error state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head[r] <= '0;
        tail[r] <= '0;
        cq_head[r] <= '0;
        cq_tail[r] <= '0;
        cq_alloc[r] <= '0;
        cq_phase[r] <= 1'b1;
        in_flight[r] <= '0;
        started[r] <= 1'b0;
        reset_busy[r] <= 1'b0;
        halted[r] <= 1'b0;
        error_valid[r] <= 1'b0;
        error_index[r] <= '0;
        reset_ready[r] <= 1'b0;
      end else begin
        if (write_here && reg_write_offset == RING_TAIL) begin
          tail[r] <= reg_write_data[INDEX_W-1:0] & mask[r];
        end
        if (write_here && reg_write_offset == RING_CQ_HEAD) begin
          cq_head[r] <= reg_write_data[INDEX_W-1:0] & cq_mask[r];
        end

        if (issue_here) begin
          head[r] <= (head[r] + INDEX_W'(issue_count)) & mask[r];
          cq_alloc[r] <= alloc_sum[INDEX_W-1:0] & cq_mask[r];
          if (alloc_sum > {1'b0, cq_mask[r]}) begin
            cq_phase[r] <= !cq_phase[r];
          end
        end
        if (issue_here || retire_here || slot_here) begin
          in_flight[r] <= in_flight_next;
        end

        if (retire_delivered) begin
          cq_tail[r] <= (cq_tail[r] + INDEX_W'(retire_s1.count)) & cq_mask[r];
        end
        if (retire_here && retire_s1.cq_error) begin
          halted[r] <= 1'b1;
          if (!error_valid[r]) begin
            error_valid[r] <= 1'b1;
            error_index[r] <= retire_s1.desc_index;
          end
        end

        if (command_reset) begin
          started[r] <= 1'b0;
          reset_busy[r] <= 1'b1;
        end else if (command_stop) begin
          started[r] <= 1'b0;
        end else if (command_start) begin
          started[r] <= 1'b1;
        end

        // Nothing else can touch the ring in the cycle its reset completes
        reset_ready[r] <= reset_busy[r] && (in_flight[r] == '0) && !clear_pick[r];
        if (clear_pick[r]) begin
          reset_busy[r] <= 1'b0;
          head[r] <= '0;
          tail[r] <= '0;
          cq_head[r] <= '0;
          cq_tail[r] <= '0;
          cq_alloc[r] <= '0;
          cq_phase[r] <= 1'b1;
          halted[r] <= 1'b0;
          error_valid[r] <= 1'b0;
          error_index[r] <= '0;
        end
      end
    end

    // Interrupt coalescing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq_count[r] <= '0;
        irq_elapsed[r] <= '0;
        irq_timer_hit[r] <= 1'b0;
        irq_pending[r] <= 1'b0;
      end else if (clear_pick[r] || !irq_enable[r]) begin
        irq_count[r] <= '0;
        irq_elapsed[r] <= '0;
        irq_timer_hit[r] <= 1'b0;
        if (clear_pick[r]) begin
          irq_pending[r] <= 1'b0;
        end else if (irq_take_valid && irq_take_ring == RING_W'(r)) begin
          irq_pending[r] <= 1'b0;
        end
      end else if (irq_fire) begin
        irq_count[r] <= '0;
        irq_elapsed[r] <= '0;
        irq_timer_hit[r] <= 1'b0;
        irq_pending[r] <= 1'b1;
      end else begin
        irq_count[r] <= irq_count_sum;
        if (irq_count[r] != '0) begin
          irq_elapsed[r] <= irq_elapsed[r] + 1'b1;
        end
        irq_timer_hit[r] <= (irq_count[r] != '0) && (irq_timer[r] != '0) &&
                            (irq_elapsed[r] >= irq_timer[r]);
        if (irq_take_valid && irq_take_ring == RING_W'(r)) begin
          irq_pending[r] <= 1'b0;
        end
      end
    end

    // Eligibility for the fetch arbiter
    assign ring_can_fetch[r] = started[r] && !halted[r] && !reset_busy[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_eligible[r] <= 1'b0;
      end else begin
        ring_eligible[r] <= ring_can_fetch[r] && (tail[r] != head[r]) &&
                            (in_flight[r] < limit_effective[r]) &&
                            (((cq_alloc[r] + 1'b1) & cq_mask[r]) != cq_head[r]) &&
                            ((in_flight[r] < INFLIGHT_W'(RING_OWNED_SLOTS)) ||
                             (shared_free != '0));
      end
    end

    // Snapshot and register views
    always_comb begin
      ring_view[r].base = base[r];
      ring_view[r].head = head[r];
      ring_view[r].tail = tail[r];
      ring_view[r].mask = mask[r];
      ring_view[r].cq_base = cq_base[r];
      ring_view[r].cq_mask = cq_mask[r];
      ring_view[r].cq_head = cq_head[r];
      ring_view[r].cq_alloc = cq_alloc[r];
      ring_view[r].cq_phase = cq_phase[r];
      ring_view[r].in_flight = in_flight[r];
      ring_view[r].limit = limit_effective[r];
    end

    always_comb begin
      read_word[r] = '0;
      unique case (reg_read_offset)
        RING_BASE_LO: read_word[r] = {base[r][25:0], 6'b0};
        RING_BASE_HI: read_word[r] = base[r][RING_ADDR_W-1:26];
        RING_SIZE: read_word[r][4:0] = size[r];
        RING_HEAD: read_word[r][INDEX_W-1:0] = head[r];
        RING_TAIL: read_word[r][INDEX_W-1:0] = tail[r];
        RING_CQ_BASE_LO: read_word[r] = {cq_base[r][25:0], 6'b0};
        RING_CQ_BASE_HI: read_word[r] = cq_base[r][RING_ADDR_W-1:26];
        RING_CQ_SIZE: read_word[r][4:0] = cq_size[r];
        RING_CQ_HEAD: read_word[r][INDEX_W-1:0] = cq_head[r];
        RING_CQ_TAIL: read_word[r][INDEX_W-1:0] = cq_tail[r];
        RING_STATUS: begin
          read_word[r][RING_STATUS_STARTED] = started[r];
          read_word[r][RING_STATUS_RESET_BUSY] = reset_busy[r];
          read_word[r][RING_STATUS_HALTED] = halted[r];
          read_word[r][RING_STATUS_INFLIGHT_LSB+:INFLIGHT_W] = in_flight[r];
        end
        RING_CFG: begin
          read_word[r][7:0] = weight_store[r];
          read_word[r][16+:INFLIGHT_W] = limit[r];
        end
        RING_IRQ_ADDR_LO: read_word[r] = irq_addr[r][31:0];
        RING_IRQ_ADDR_HI: read_word[r] = irq_addr[r][ADDR_W-1:32];
        RING_IRQ_DATA: read_word[r] = irq_data[r];
        RING_IRQ_CFG: read_word[r] = {irq_enable[r], 23'b0, irq_threshold[r]};
        RING_IRQ_TIMER: read_word[r] = irq_timer[r];
        RING_ERROR: read_word[r] = {error_index[r], 15'b0, error_valid[r]};
        default: read_word[r] = '0;
      endcase
    end
  end

  assign reg_read_data = read_word[reg_read_ring[RING_IDX_W-1:0]];

  // Fetch snapshot of one ring
  always_ff @(posedge clk) begin
    if (snap_valid) begin
      snapshot <= ring_view[snap_ring[RING_IDX_W-1:0]];
    end
  end

  // Shared slot count lags the in-flight counts by one cycle. The fetch
  // pipeline spaces its commits further apart than that, so the lag only ever
  // makes it more cautious after a retire.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_delta_issue <= '0;
      shared_delta_retire <= '0;
      shared_delta_slot <= '0;
      shared_used <= '0;
    end else begin
      shared_delta_issue <= issue_valid ? shared_delta[issue_ring[RING_IDX_W-1:0]] : '0;
      shared_delta_retire <= (retire_valid_s1 && !(issue_valid && issue_ring == retire_s1.ring)) ?
                             shared_delta[retire_s1.ring[RING_IDX_W-1:0]] : '0;
      // Each ring's change counts once, through the first of the three events naming it
      shared_delta_slot <= (slot_valid_s1 && !(issue_valid && issue_ring == slot_ring_s1) &&
                            !(retire_valid_s1 && retire_s1.ring == slot_ring_s1)) ?
                           shared_delta[slot_ring_s1[RING_IDX_W-1:0]] : '0;
      shared_used <= shared_used + INFLIGHT_W'(shared_delta_issue) +
                     INFLIGHT_W'(shared_delta_retire) + INFLIGHT_W'(shared_delta_slot);
    end
  end

  assign shared_free = INFLIGHT_W'(SHARED_SLOTS) - shared_used;

  // Completion-queue write errors, reported at the failed burst's first entry. The entry
  // address takes a second cycle, so the ring select and the add sit in different stages.
  logic cq_error_s2;
  logic [RING_W-1:0] cq_error_ring_s2;
  logic [RING_ADDR_W-1:0] cq_error_base_s2;
  logic [INDEX_W-1:0] cq_error_tail_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_error_s2 <= 1'b0;
      cq_error_valid <= 1'b0;
    end else begin
      cq_error_s2 <= retire_valid_s1 && retire_s1.cq_error;
      cq_error_valid <= cq_error_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid_s1 && retire_s1.cq_error) begin
      cq_error_ring_s2 <= retire_s1.ring;
      cq_error_base_s2 <= cq_base[retire_s1.ring[RING_IDX_W-1:0]];
      cq_error_tail_s2 <= cq_tail[retire_s1.ring[RING_IDX_W-1:0]];
    end
    if (cq_error_s2) begin
      cq_error_event.unit <= UNIT_SCHED;
      cq_error_event.code <= ST_BUS_ERROR;
      cq_error_event.ring <= cq_error_ring_s2;
      cq_error_event.job  <= '0;
      cq_error_event.addr <= {cq_error_base_s2, 6'b0} + {(ADDR_W - INDEX_W - 4)'(0), cq_error_tail_s2, 4'b0};
    end
  end

  // Ring clear towards the scheduler, one ring per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sched_ring_clear_valid <= 1'b0;
      host_sched_ring_clear_ring  <= '0;
    end else begin
      host_sched_ring_clear_valid <= (reset_ready != '0);
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (clear_pick[r]) begin
          host_sched_ring_clear_ring <= RING_W'(r);
        end
      end
    end
  end

  // Interrupt message parameters of one ring
  always_ff @(posedge clk) begin
    msg_irq_addr <= irq_addr[msg_ring[RING_IDX_W-1:0]];
    msg_irq_data <= irq_data[msg_ring[RING_IDX_W-1:0]];
  end

endmodule
