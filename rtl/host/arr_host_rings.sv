// Ring and completion-queue state for every ring
//
// Each ring keeps in an arr_host_ring what the eligibility check, the slot accounting
// and the interrupt timers look at in every cycle, and each update is decoded for it
// from the ring number of the event, so nothing here needs a wide search. What is read one
// ring at a time lives in RAMs: the bases and weight, the interrupt address, data,
// threshold and timer, a copy of the threshold and timer for the retire path, the
// completion-queue tail, descriptor index and record count, and the first error index.
// Register writes update one field of a word read earlier by the same access.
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
    input  logic                    reg_lookup_valid,
    input  logic [      RING_W-1:0] reg_lookup_ring,
    input  logic [REG_OFFSET_W-1:0] reg_lookup_offset,
    input  logic [      RING_W-1:0] reg_read_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    reg_read_valid,
    output logic                    reg_read_ready,
    input  logic [REG_OFFSET_W-1:0] reg_read_offset,
    output logic [ AXIL_DATA_W-1:0] reg_read_data,

    output logic           [ NUM_RINGS-1:0] ring_eligible,
    output logic           [ NUM_RINGS-1:0] ring_can_fetch,
    input  logic                            snap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [    RING_W-1:0] snap_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            snap_stall,
    output ring_snapshot_t                  snapshot,
    output logic           [INFLIGHT_W-1:0] shared_free,
    input  logic                            issue_valid,
    input  logic           [    RING_W-1:0] issue_ring,
    input  logic           [   BURST_W-1:0] issue_count,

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
    input  logic                 msg_read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   RING_W-1:0] msg_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   ADDR_W-1:0] msg_irq_addr,
    output logic [         31:0] msg_irq_data
);

  typedef struct packed {
    logic [RING_ADDR_W-1:0] base;
    logic [RING_ADDR_W-1:0] cq_base;
    logic [7:0]             weight;
  } ring_addr_t;

  typedef struct packed {
    logic [31:0] timer;
    logic [7:0]  threshold;
  } ring_coalesce_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [31:0]       data;
    ring_coalesce_t    coalesce;
  } ring_irq_t;

  typedef struct packed {
    logic [INDEX_W-1:0] cq_tail;
    logic [INDEX_W-1:0] desc_index;
    logic [8:0]         irq_count;
  } ring_retire_t;

  localparam int unsigned ADDR_WORD_W = $bits(ring_addr_t);
  localparam int unsigned RETIRE_WORD_W = $bits(ring_retire_t);
  localparam int unsigned IRQ_WORD_W = $bits(ring_irq_t);
  localparam int unsigned COALESCE_WORD_W = $bits(ring_coalesce_t);
  localparam ring_coalesce_t COALESCE_RESET = '{timer: '0, threshold: 8'(IRQ_COUNT_DEFAULT)};

  // Per-ring state
  logic [4:0] size[NUM_RINGS];
  logic [4:0] cq_size[NUM_RINGS];
  logic [INFLIGHT_W-1:0] limit[NUM_RINGS];
  logic [INFLIGHT_W-1:0] in_flight[NUM_RINGS];
  logic [INDEX_W-1:0] cq_mask[NUM_RINGS];
  logic [NUM_RINGS-1:0] started;
  logic [NUM_RINGS-1:0] reset_busy;
  logic [NUM_RINGS-1:0] halted;
  logic [NUM_RINGS-1:0] error_valid;
  logic [NUM_RINGS-1:0] cq_tail_zero;
  logic [NUM_RINGS-1:0] irq_enable;
  logic [NUM_RINGS-1:0] irq_count_zero;
  logic [NUM_RINGS-1:0] irq_timer_hit;
  logic signed [3:0] shared_delta[NUM_RINGS];
  ring_snapshot_t ring_view[NUM_RINGS];

  // Base and interrupt RAMs. A RAM word reads as zero until its ring first writes it.
  logic [NUM_RINGS-1:0] addr_written;
  logic [NUM_RINGS-1:0] irq_written;
  logic addr_read;
  logic [RING_IDX_W-1:0] addr_read_ring;
  logic [ADDR_WORD_W-1:0] addr_read_data;
  logic addr_read_written_q;
  ring_addr_t addr_word;
  logic addr_write;
  ring_addr_t addr_write_word;
  logic irq_read;
  logic [RING_IDX_W-1:0] irq_read_ring;
  logic [IRQ_WORD_W-1:0] irq_read_data;
  logic irq_read_written_q;
  ring_irq_t irq_word;
  logic irq_write;
  ring_irq_t irq_write_word;

  // Threshold and timer of a retiring ring, and the first error index
  logic [COALESCE_WORD_W-1:0] coalesce_read_data;
  logic coalesce_read_written_q;
  ring_coalesce_t coalesce_s1;
  logic [8:0] irq_threshold_s1;
  logic [RING_IDX_W-1:0] retire_ring_s1;
  logic retire_delivered_s1;
  logic [RETIRE_WORD_W-1:0] retire_read_data;
  ring_retire_t retire_old_s1;
  ring_retire_t retire_new_s1;
  logic [8:0] irq_count_sum_s1;
  logic irq_fire_s1;
  logic retire_write_q;
  logic [RING_IDX_W-1:0] retire_write_ring_q;
  ring_retire_t retire_write_word_q;
  logic cq_tail_read;
  logic [INDEX_W-1:0] cq_tail_read_data;
  logic cq_tail_read_zero_q;
  logic error_write;
  logic error_read;
  logic [INDEX_W-1:0] error_read_data;
  logic error_read_valid_q;

  // Readers of the RAMs
  logic cq_read;
  logic reg_addr_space;
  logic reg_irq_space;
  logic lookup_addr_space;
  logic lookup_irq_space;
  logic lookup_addr_read;
  logic lookup_irq_read;
  logic reg_addr_read;
  logic reg_irq_read;
  logic reg_issued_q;
  logic reg_irq_issued_q;
  ring_addr_t reg_addr_word_q;
  ring_irq_t reg_irq_word_q;
  logic msg_fresh_q;
  logic [ADDR_W-1:0] msg_addr_q;
  logic [31:0] msg_data_q;
  ring_snapshot_t snap_q;

  // Register write target
  logic [RING_IDX_W-1:0] write_ring_index;
  logic write_cfg_writable;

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
    logic retire_here;

    assign retire_here = retire_valid_s1 && (retire_s1.ring == RING_W'(r));

    arr_host_ring ring (
        .clk            (clk),
        .rst_n          (rst_n),
        .write_valid    (reg_write_valid && (reg_write_ring == RING_W'(r))),
        .write_offset   (reg_write_offset),
        .write_data     (reg_write_data),
        .write_bits     (reg_write_bits),
        .issue_valid    (issue_valid && (issue_ring == RING_W'(r))),
        .issue_count    (issue_count),
        .retire_valid   (retire_here),
        .retire_count   (retire_s1.count),
        .retire_cq_error(retire_s1.cq_error),
        .retire_dropped (retire_s1.dropped),
        .retire_fire    (irq_fire_s1),
        .retire_timer   (coalesce_s1.timer),
        .slot_valid     (slot_valid_s1 && (slot_ring_s1 == RING_W'(r))),
        .slot_release   (slot_release_s1),
        .clear          (clear_pick[r]),
        .irq_take       (irq_take_valid && (irq_take_ring == RING_W'(r))),
        .shared_free    (shared_free),
        .can_fetch      (ring_can_fetch[r]),
        .eligible       (ring_eligible[r]),
        .reset_ready    (reset_ready[r]),
        .shared_delta   (shared_delta[r]),
        .view           (ring_view[r]),
        .size           (size[r]),
        .cq_size        (cq_size[r]),
        .limit          (limit[r]),
        .in_flight      (in_flight[r]),
        .cq_mask        (cq_mask[r]),
        .started        (started[r]),
        .reset_busy     (reset_busy[r]),
        .halted         (halted[r]),
        .error_valid    (error_valid[r]),
        .cq_tail_zero   (cq_tail_zero[r]),
        .irq_enable     (irq_enable[r]),
        .irq_count_zero (irq_count_zero[r]),
        .irq_timer_hit  (irq_timer_hit[r]),
        .irq_pending    (irq_pending[r])
    );
  end

  // RAM readers: a completion-queue error first, then the fetch snapshot, which waits a
  // cycle when it loses, then a register access. Messages read the interrupt RAM ahead of
  // register accesses. A register access that loses holds its decode stage until it reads.
  assign cq_read = retire_valid_s1 && retire_s1.cq_error;
  assign snap_stall = snap_valid && cq_read;

  function automatic logic [1:0] ram_space(input logic [REG_OFFSET_W-1:0] offset);
    unique case (offset)
      RING_BASE_LO, RING_BASE_HI, RING_CQ_BASE_LO, RING_CQ_BASE_HI, RING_CFG: return 2'b01;
      RING_IRQ_ADDR_LO, RING_IRQ_ADDR_HI, RING_IRQ_DATA, RING_IRQ_CFG, RING_IRQ_TIMER: return 2'b10;
      default: return 2'b00;
    endcase
  endfunction

  assign {reg_irq_space, reg_addr_space} = ram_space(reg_read_offset);
  assign {lookup_irq_space, lookup_addr_space} = ram_space(reg_lookup_offset);

  // A register access reads as its request arrives, or later while the decode stage waits
  assign lookup_addr_read = reg_lookup_valid && lookup_addr_space && !cq_read && !snap_valid;
  assign lookup_irq_read = reg_lookup_valid && lookup_irq_space && !msg_read_valid;
  assign reg_addr_read = reg_read_valid && reg_addr_space && !reg_issued_q && !cq_read && !snap_valid;
  assign reg_irq_read = reg_read_valid && reg_irq_space && !reg_issued_q && !msg_read_valid;
  assign reg_read_ready = !(reg_addr_space || reg_irq_space) || reg_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_issued_q <= 1'b0;
      reg_irq_issued_q <= 1'b0;
    end else begin
      reg_issued_q <= lookup_addr_read || lookup_irq_read || reg_addr_read || reg_irq_read;
      reg_irq_issued_q <= lookup_irq_read || reg_irq_read;
    end
  end

  always_comb begin
    addr_read = 1'b1;
    addr_read_ring = reg_read_ring[RING_IDX_W-1:0];
    if (cq_read) begin
      addr_read_ring = retire_s1.ring[RING_IDX_W-1:0];
    end else if (snap_valid) begin
      addr_read_ring = snap_ring[RING_IDX_W-1:0];
    end else if (lookup_addr_read) begin
      addr_read_ring = reg_lookup_ring[RING_IDX_W-1:0];
    end else if (!reg_addr_read) begin
      addr_read = 1'b0;
    end
  end

  always_comb begin
    irq_read = 1'b1;
    irq_read_ring = reg_read_ring[RING_IDX_W-1:0];
    if (msg_read_valid) begin
      irq_read_ring = msg_ring[RING_IDX_W-1:0];
    end else if (lookup_irq_read) begin
      irq_read_ring = reg_lookup_ring[RING_IDX_W-1:0];
    end else if (!reg_irq_read) begin
      irq_read = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_read_written_q <= 1'b0;
      irq_read_written_q  <= 1'b0;
    end else begin
      if (addr_read) begin
        addr_read_written_q <= addr_written[addr_read_ring];
      end
      if (irq_read) begin
        irq_read_written_q <= irq_written[irq_read_ring];
      end
    end
  end

  assign addr_word = addr_read_written_q ? ring_addr_t'(addr_read_data) : '0;
  assign irq_word = irq_read_written_q ? ring_irq_t'(irq_read_data) : '{
          addr: '0,
          data: '0,
          coalesce: COALESCE_RESET
      };

  // Register writes merge one field into the word their own read returned
  assign write_ring_index = reg_write_ring[RING_IDX_W-1:0];
  assign write_cfg_writable = !started[write_ring_index] && (in_flight[write_ring_index] == '0);

  always_ff @(posedge clk) begin
    if (reg_issued_q && !reg_irq_issued_q) begin
      reg_addr_word_q <= addr_word;
    end
    if (reg_irq_issued_q) begin
      reg_irq_word_q <= irq_word;
    end
  end

  always_comb begin
    addr_write = 1'b0;
    addr_write_word = reg_addr_word_q;
    irq_write = 1'b0;
    irq_write_word = reg_irq_word_q;
    unique case (reg_write_offset)
      RING_BASE_LO: begin
        addr_write = write_cfg_writable;
        addr_write_word.base[25:0] = reg_write_data[31:6];
      end
      RING_BASE_HI: begin
        addr_write = write_cfg_writable;
        addr_write_word.base[RING_ADDR_W-1:26] = reg_write_data;
      end
      RING_CQ_BASE_LO: begin
        addr_write = write_cfg_writable;
        addr_write_word.cq_base[25:0] = reg_write_data[31:6];
      end
      RING_CQ_BASE_HI: begin
        addr_write = write_cfg_writable;
        addr_write_word.cq_base[RING_ADDR_W-1:26] = reg_write_data;
      end
      RING_CFG: begin
        addr_write = 1'b1;
        addr_write_word.weight = reg_write_data[7:0];
      end
      RING_IRQ_ADDR_LO: begin
        irq_write = 1'b1;
        irq_write_word.addr[31:0] = reg_write_data;
      end
      RING_IRQ_ADDR_HI: begin
        irq_write = 1'b1;
        irq_write_word.addr[ADDR_W-1:32] = reg_write_data;
      end
      RING_IRQ_DATA: begin
        irq_write = 1'b1;
        irq_write_word.data = reg_write_data;
      end
      RING_IRQ_CFG: begin
        irq_write = 1'b1;
        irq_write_word.coalesce.threshold = reg_write_data[7:0];
      end
      RING_IRQ_TIMER: begin
        irq_write = 1'b1;
        irq_write_word.coalesce.timer = reg_write_data;
      end
      default: ;
    endcase
    addr_write = addr_write && reg_write_valid;
    irq_write  = irq_write && reg_write_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_written <= '0;
      irq_written  <= '0;
    end else begin
      if (addr_write) begin
        addr_written[write_ring_index] <= 1'b1;
      end
      if (irq_write) begin
        irq_written[write_ring_index] <= 1'b1;
      end
    end
  end

  arr_ram_1r1w #(
      .WIDTH(ADDR_WORD_W),
      .DEPTH(NUM_RINGS)
  ) addr_ram (
      .clk         (clk),
      .write_enable(addr_write),
      .write_addr  (write_ring_index),
      .write_data  (addr_write_word),
      .read_enable (addr_read),
      .read_addr   (addr_read_ring),
      .read_data   (addr_read_data)
  );

  arr_ram_1r1w #(
      .WIDTH(IRQ_WORD_W),
      .DEPTH(NUM_RINGS)
  ) irq_ram (
      .clk         (clk),
      .write_enable(irq_write),
      .write_addr  (write_ring_index),
      .write_data  (irq_write_word),
      .read_enable (irq_read),
      .read_addr   (irq_read_ring),
      .read_data   (irq_read_data)
  );

  // The retire path reads the threshold and timer of its ring from a copy with a read
  // port of its own, so it never waits for messages or register reads
  arr_ram_1r1w #(
      .WIDTH(COALESCE_WORD_W),
      .DEPTH(NUM_RINGS),
      .MACRO(1'b1)
  ) coalesce_ram (
      .clk         (clk),
      .write_enable(irq_write),
      .write_addr  (write_ring_index),
      .write_data  (irq_write_word.coalesce),
      .read_enable (sched_host_retire_valid),
      .read_addr   (sched_host_retire.ring[RING_IDX_W-1:0]),
      .read_data   (coalesce_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coalesce_read_written_q <= 1'b0;
    end else if (sched_host_retire_valid) begin
      coalesce_read_written_q <= irq_written[sched_host_retire.ring[RING_IDX_W-1:0]];
    end
  end

  assign coalesce_s1 = coalesce_read_written_q ? ring_coalesce_t'(coalesce_read_data) :
                       COALESCE_RESET;
  assign irq_threshold_s1 = (coalesce_s1.threshold == '0) ? 9'd1 : {1'b0, coalesce_s1.threshold};

  // Tail, descriptor index and record count of the retiring ring. A cleared ring's flags
  // mask the stale word, and the word written in the cycle of the read is taken from the
  // write register.
  assign retire_ring_s1 = retire_s1.ring[RING_IDX_W-1:0];
  assign retire_delivered_s1 = retire_valid_s1 && !retire_s1.cq_error && !retire_s1.dropped;

  arr_ram_1r1w #(
      .WIDTH(RETIRE_WORD_W),
      .DEPTH(NUM_RINGS),
      .MACRO(1'b1)
  ) retire_ram (
      .clk         (clk),
      .write_enable(retire_delivered_s1),
      .write_addr  (retire_ring_s1),
      .write_data  (retire_new_s1),
      .read_enable (sched_host_retire_valid),
      .read_addr   (sched_host_retire.ring[RING_IDX_W-1:0]),
      .read_data   (retire_read_data)
  );

  always_comb begin
    retire_old_s1 = ring_retire_t'(retire_read_data);
    if (retire_write_q && retire_write_ring_q == retire_ring_s1) begin
      retire_old_s1 = retire_write_word_q;
    end
    if (cq_tail_zero[retire_ring_s1]) begin
      retire_old_s1.cq_tail = '0;
      retire_old_s1.desc_index = '0;
    end
    if (irq_count_zero[retire_ring_s1]) begin
      retire_old_s1.irq_count = '0;
    end
  end

  assign irq_count_sum_s1 = retire_old_s1.irq_count + 9'(retire_s1.count);
  assign irq_fire_s1 = irq_enable[retire_ring_s1] &&
                       ((irq_count_sum_s1 >= irq_threshold_s1) || irq_timer_hit[retire_ring_s1]);

  always_comb begin
    retire_new_s1.cq_tail = (retire_old_s1.cq_tail + INDEX_W'(retire_s1.count)) &
                            cq_mask[retire_ring_s1];
    retire_new_s1.desc_index = (retire_old_s1.desc_index + INDEX_W'(retire_s1.count)) &
                               ring_view[retire_ring_s1].mask;
    retire_new_s1.irq_count = irq_count_sum_s1;
    if (irq_fire_s1 || !irq_enable[retire_ring_s1]) begin
      retire_new_s1.irq_count = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_write_q <= 1'b0;
    end else begin
      retire_write_q <= retire_delivered_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_delivered_s1) begin
      retire_write_ring_q <= retire_ring_s1;
      retire_write_word_q <= retire_new_s1;
    end
  end

  // Register reads of CQ_TAIL go to a copy, so they never wait for the retire path
  assign cq_tail_read = reg_lookup_valid && (reg_lookup_offset == RING_CQ_TAIL);

  arr_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(NUM_RINGS),
      .MACRO(1'b1)
  ) cq_tail_ram (
      .clk         (clk),
      .write_enable(retire_delivered_s1),
      .write_addr  (retire_ring_s1),
      .write_data  (retire_new_s1.cq_tail),
      .read_enable (cq_tail_read),
      .read_addr   (reg_lookup_ring[RING_IDX_W-1:0]),
      .read_data   (cq_tail_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_read_zero_q <= 1'b1;
    end else if (cq_tail_read) begin
      cq_tail_read_zero_q <= cq_tail_zero[reg_lookup_ring[RING_IDX_W-1:0]];
    end
  end

  // First undelivered descriptor of each ring. We take the index from the ring's own count,
  // because the scheduler's copy sits in a job table word that can be uncorrectable. The
  // valid bit is sampled with the read, so a register read that meets the write sees neither.
  assign error_write = retire_valid_s1 && retire_s1.cq_error &&
                       !error_valid[retire_s1.ring[RING_IDX_W-1:0]];
  assign error_read = reg_lookup_valid && (reg_lookup_offset == RING_ERROR);

  arr_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(NUM_RINGS),
      .MACRO(1'b1)
  ) error_ram (
      .clk         (clk),
      .write_enable(error_write),
      .write_addr  (retire_s1.ring[RING_IDX_W-1:0]),
      .write_data  (retire_old_s1.desc_index),
      .read_enable (error_read),
      .read_addr   (reg_lookup_ring[RING_IDX_W-1:0]),
      .read_data   (error_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_read_valid_q <= 1'b0;
    end else if (error_read) begin
      error_read_valid_q <= error_valid[reg_lookup_ring[RING_IDX_W-1:0]];
    end
  end

  // Register reads, the ring picked first
  always_comb begin
    logic [RING_IDX_W-1:0] ring;
    ring = reg_read_ring[RING_IDX_W-1:0];
    reg_read_data = '0;
    unique case (reg_read_offset)
      RING_BASE_LO: reg_read_data = {addr_word.base[25:0], 6'b0};
      RING_BASE_HI: reg_read_data = addr_word.base[RING_ADDR_W-1:26];
      RING_SIZE: reg_read_data[4:0] = size[ring];
      RING_HEAD: reg_read_data[INDEX_W-1:0] = ring_view[ring].head;
      RING_TAIL: reg_read_data[INDEX_W-1:0] = ring_view[ring].tail;
      RING_CQ_BASE_LO: reg_read_data = {addr_word.cq_base[25:0], 6'b0};
      RING_CQ_BASE_HI: reg_read_data = addr_word.cq_base[RING_ADDR_W-1:26];
      RING_CQ_SIZE: reg_read_data[4:0] = cq_size[ring];
      RING_CQ_HEAD: reg_read_data[INDEX_W-1:0] = ring_view[ring].cq_head;
      RING_CQ_TAIL: reg_read_data[INDEX_W-1:0] = cq_tail_read_zero_q ? '0 : cq_tail_read_data;
      RING_STATUS: begin
        reg_read_data[RING_STATUS_STARTED] = started[ring];
        reg_read_data[RING_STATUS_RESET_BUSY] = reset_busy[ring];
        reg_read_data[RING_STATUS_HALTED] = halted[ring];
        reg_read_data[RING_STATUS_INFLIGHT_LSB+:INFLIGHT_W] = in_flight[ring];
      end
      RING_CFG: begin
        reg_read_data[7:0] = addr_word.weight;
        reg_read_data[16+:INFLIGHT_W] = limit[ring];
      end
      RING_IRQ_ADDR_LO: reg_read_data = irq_word.addr[31:0];
      RING_IRQ_ADDR_HI: reg_read_data = irq_word.addr[ADDR_W-1:32];
      RING_IRQ_DATA: reg_read_data = irq_word.data;
      RING_IRQ_CFG: reg_read_data = {irq_enable[ring], 23'b0, irq_word.coalesce.threshold};
      RING_IRQ_TIMER: reg_read_data = irq_word.coalesce.timer;
      RING_ERROR: begin
        if (error_read_valid_q) begin
          reg_read_data = {error_read_data, 15'b0, 1'b1};
        end
      end
      default: reg_read_data = '0;
    endcase
  end

  // Fetch snapshot of one ring, its bases read from the RAM in the same cycle
  always_ff @(posedge clk) begin
    if (snap_valid) begin
      snap_q <= ring_view[snap_ring[RING_IDX_W-1:0]];
    end
  end

  always_comb begin
    snapshot = snap_q;
    snapshot.base = addr_word.base;
    snapshot.cq_base = addr_word.cq_base;
    snapshot.weight = addr_word.weight;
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
      cq_error_tail_s2 <= retire_old_s1.cq_tail;
    end
    if (cq_error_s2) begin
      cq_error_event.unit <= UNIT_SCHED;
      cq_error_event.code <= ST_BUS_ERROR;
      cq_error_event.ring <= cq_error_ring_s2;
      cq_error_event.job <= '0;
      cq_error_event.addr <= {addr_word.cq_base, 6'b0} + {(ADDR_W - INDEX_W - 4)'(0), cq_error_tail_s2, 4'b0};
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

  // Interrupt message parameters of one ring, held for the message after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_fresh_q <= 1'b0;
    end else begin
      msg_fresh_q <= msg_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (msg_fresh_q) begin
      msg_addr_q <= irq_word.addr;
      msg_data_q <= irq_word.data;
    end
  end

  assign msg_irq_addr = msg_fresh_q ? irq_word.addr : msg_addr_q;
  assign msg_irq_data = msg_fresh_q ? irq_word.data : msg_data_q;

endmodule
