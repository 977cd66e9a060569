// Error manager: completion counts per status, ECC error injection and the scrubber
//
// Every job's final status is counted as the scheduler stores it. The scrubber walks the
// job table and the SA cache entries, one word per interval, alternating between the two,
// and each memory reads the word when its own traffic leaves the port free. Single-bit
// errors are corrected in place by the memory and counted here. An uncorrectable job
// table word is reported to the first-error capture from here, while an uncorrectable SA
// entry is repaired and reported by the SA cache itself. The victim buffer answers each SA
// request on a result port of its own.
module arr_err
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS  = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                   host_err_reg_req_valid,
    input  logic [AXIL_ADDR_W-1:0] host_err_reg_req_addr,
    output logic [AXIL_DATA_W-1:0] err_host_reg_read_data,
    input  logic                   host_err_reg_write_valid,
    input  logic [AXIL_ADDR_W-1:0] host_err_reg_write_addr,
    input  logic [AXIL_DATA_W-1:0] host_err_reg_write_data,

    input logic    sched_err_done_valid,
    input status_e sched_err_done_status,

    input  logic                             sched_err_scrub_ready,
    output logic                             err_sched_scrub_valid,
    output logic          [SCRUB_ADDR_W-1:0] err_sched_scrub_addr,
    input  logic                             sched_err_scrub_result_valid,
    input  scrub_result_t                    sched_err_scrub_result,
    output logic                             err_sched_inject_info_valid,
    output logic                             err_sched_inject_result_valid,
    output logic                             err_sched_inject_link_valid,
    output ecc_inject_t                      err_sched_inject,
    input  logic                             sched_err_inject_applied,

    input  logic                             sa_err_scrub_ready,
    output logic                             err_sa_scrub_valid,
    output logic          [SCRUB_ADDR_W-1:0] err_sa_scrub_addr,
    input  logic                             sa_err_scrub_result_valid,
    input  scrub_result_t                    sa_err_scrub_result,
    input  logic                             sa_err_victim_result_valid,
    input  scrub_result_t                    sa_err_victim_result,
    output logic                             err_sa_inject_valid,
    output ecc_memory_e                      err_sa_inject_memory,
    output ecc_inject_t                      err_sa_inject,
    input  logic                             sa_err_inject_applied,

    output logic                    err_dma_wdog_tick,
    output logic [WDOG_LIMIT_W-1:0] err_dma_wdog_limit,
    input  logic                    dma_err_timeout_valid,
    input  logic [       JOB_W-1:0] dma_err_timeout_job,
    output logic                    err_sched_timeout_valid,
    output logic [       JOB_W-1:0] err_sched_timeout_job,

    output logic                                              err_sched_wdog_tick,
    output logic       [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] err_sched_wdog_limit,
    input  logic                                              sched_err_engine_timeout_valid,
    input  logic                                              sched_err_timeout_report_valid,
    input  err_event_t                                        sched_err_timeout_report,
    input  logic       [           JOB_W:0]                   sched_err_wdog_held,
    input  logic                                              sched_err_fault_report_valid,
    input  err_event_t                                        sched_err_fault_report,

    input logic              sched_err_halt_valid,
    input logic [RING_W-1:0] sched_err_halt_ring,
    input logic              sched_err_halt_lost_info,
    input logic              host_err_ring_clear_valid,
    input logic [RING_W-1:0] host_err_ring_clear_ring,

    output logic       err_host_err_valid,
    output err_event_t err_host_err
);

  localparam int unsigned NUM_STATUS = 12;
  localparam int unsigned COUNT_W = 32;
  // Three scrub results a cycle, each with its own corrected count
  localparam int unsigned STEP_W = $bits(scrub_count_t) + 2;
  localparam int unsigned JOB_INDEX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned INTERVAL_W = 16;
  localparam logic [INTERVAL_W-1:0] INTERVAL_DEFAULT = 16'd256;
  localparam logic [WDOG_LIMIT_W-1:0] WDOG_DMA_DEFAULT = 16'd1024;

  // ECC_INJECT fields
  localparam int unsigned INJECT_FIRST_LSB = 0;
  localparam int unsigned INJECT_SECOND_LSB = 12;
  localparam int unsigned INJECT_SECOND_EN = 24;
  localparam int unsigned INJECT_MEMORY_LSB = 27;
  localparam int unsigned INJECT_ARM = 31;

  // Status counters
  logic [NUM_STATUS-1:0][COUNT_W-1:0] status_count_q;

  // Injection
  logic inject_armed_q;
  ecc_memory_e inject_memory_q;
  ecc_inject_t inject_flip_q;
  logic inject_start;
  logic inject_applied;

  // Scrubber
  logic scrub_enable_q;
  logic [INTERVAL_W-1:0] scrub_interval_q;
  logic [INTERVAL_W-1:0] scrub_timer_q;
  logic scrub_turn_sa_q;
  logic [JOB_INDEX_W-1:0] scrub_job_q;
  logic [SA_ENTRY_W-1:0] scrub_entry_q;
  logic [15:0] job_passes_q;
  logic [15:0] sa_passes_q;
  logic scrub_request;
  logic sched_scrub_fire;
  logic sa_scrub_fire;
  logic [COUNT_W-1:0] corrected_count_q;
  logic [COUNT_W-1:0] uncorrectable_count_q;
  logic last_valid_q;
  logic last_in_sa_q;
  ecc_memory_e last_memory_q;
  logic [SCRUB_ADDR_W-1:0] last_addr_q;
  logic [STEP_W-1:0] corrected_step;
  logic sched_double;
  logic sa_double;
  logic victim_double;
  logic [STEP_W-1:0] corrected_step_q;
  logic [1:0] double_step_q;

  // Watchdogs
  logic [WDOG_TICK_W-1:0] wdog_prescale_q;
  logic [WDOG_LIMIT_W-1:0] wdog_dma_limit_q;
  logic [COUNT_W-1:0] timeout_count_q;
  logic write_wdog_dma;
  logic write_timeouts;
  logic [AXIL_DATA_W-1:0] wdog_read_data;
  logic [AXIL_DATA_W-1:0] quiesce_read_data;

  // Register writes
  logic write_count;
  logic write_inject;
  logic write_scrub_cfg;
  logic write_corrected;
  logic write_uncorrectable;
  logic write_last;
  logic [AXIL_DATA_W-1:0] read_data;

  // Register offsets are word aligned, their low two bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at(input logic [AXIL_ADDR_W-1:0] addr,
                              input logic [AXIL_ADDR_W-1:0] reg_offset);
    /* verilator lint_on UNUSEDSIGNAL */
    return addr[AXIL_ADDR_W-1:2] == reg_offset[AXIL_ADDR_W-1:2];
  endfunction

  function automatic logic [COUNT_W-1:0] saturating_add(input logic [COUNT_W-1:0] count,
                                                        input logic increment);
    return (increment && count != '1) ? count + 1'b1 : count;
  endfunction

  function automatic logic [COUNT_W-1:0] saturating_sum(input logic [COUNT_W-1:0] count,
                                                        input logic [COUNT_W-1:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  assign write_count = host_err_reg_write_valid &&
                       (host_err_reg_write_addr >= REG_STATUS_COUNT) &&
                       (host_err_reg_write_addr < REG_STATUS_COUNT + AXIL_ADDR_W'(4 * NUM_STATUS));
  assign write_inject = host_err_reg_write_valid && at(host_err_reg_write_addr, REG_ECC_INJECT);
  assign write_scrub_cfg = host_err_reg_write_valid && at(host_err_reg_write_addr, REG_SCRUB_CFG);
  assign write_corrected = host_err_reg_write_valid && at(
      host_err_reg_write_addr, REG_ECC_CORRECTED
  );
  assign write_uncorrectable = host_err_reg_write_valid && at(
      host_err_reg_write_addr, REG_ECC_UNCORRECTABLE
  );
  assign write_last = host_err_reg_write_valid && at(host_err_reg_write_addr, REG_ECC_LAST);
  assign write_wdog_dma = host_err_reg_write_valid && at(host_err_reg_write_addr, REG_WDOG_DMA);
  assign write_timeouts = host_err_reg_write_valid && at(
      host_err_reg_write_addr, REG_WDOG_TIMEOUTS
  );

  // Watchdog tick and limits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_prescale_q   <= '0;
      wdog_dma_limit_q  <= WDOG_DMA_DEFAULT;
      err_dma_wdog_tick <= 1'b0;
    end else begin
      wdog_prescale_q   <= wdog_prescale_q + 1'b1;
      err_dma_wdog_tick <= wdog_prescale_q == '1;
      if (write_wdog_dma) begin
        wdog_dma_limit_q <= host_err_reg_write_data[WDOG_LIMIT_W-1:0];
      end
    end
  end

  assign err_dma_wdog_limit = wdog_dma_limit_q;

  arr_err_wdog engine_wdog (
      .clk                 (clk),
      .rst_n               (rst_n),
      .read_addr           (host_err_reg_req_addr),
      .read_data           (wdog_read_data),
      .write_valid         (host_err_reg_write_valid),
      .write_addr          (host_err_reg_write_addr),
      .write_data          (host_err_reg_write_data),
      .tick                (err_sched_wdog_tick),
      .limit               (err_sched_wdog_limit),
      .engine_timeout_valid(sched_err_engine_timeout_valid),
      .held_count          (sched_err_wdog_held)
  );

  arr_err_quiesce #(
      .NUM_RINGS(NUM_RINGS)
  ) quiesce (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_addr       (host_err_reg_req_addr),
      .read_data       (quiesce_read_data),
      .write_valid     (host_err_reg_write_valid),
      .write_addr      (host_err_reg_write_addr),
      .halt_valid      (sched_err_halt_valid),
      .halt_ring       (sched_err_halt_ring),
      .halt_lost_info  (sched_err_halt_lost_info),
      .ring_clear_valid(host_err_ring_clear_valid),
      .ring_clear_ring (host_err_ring_clear_ring)
  );

  // Timed-out jobs are marked in the scheduler before their stand-in responses reach the
  // engine, and the first one goes to the error capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_sched_timeout_valid <= 1'b0;
      err_sched_timeout_job <= '0;
      timeout_count_q <= '0;
    end else begin
      err_sched_timeout_valid <= dma_err_timeout_valid;
      if (dma_err_timeout_valid) begin
        err_sched_timeout_job <= dma_err_timeout_job;
      end
      if (write_timeouts) begin
        timeout_count_q <= '0;
      end else begin
        timeout_count_q <= saturating_add(timeout_count_q, dma_err_timeout_valid);
      end
    end
  end

  // Completion counts, cleared by any write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_count_q <= '0;
    end else begin
      for (int code = 0; code < NUM_STATUS; code++) begin
        if (write_count && host_err_reg_write_addr[5:2] == 4'(code)) begin
          status_count_q[code] <= '0;
        end else begin
          status_count_q[code] <= saturating_add(status_count_q[code], sched_err_done_valid &&
                                                 sched_err_done_status == status_e'(code));
        end
      end
    end
  end

  // Injection: one armed request at a time, writes while armed are ignored
  assign inject_start   = write_inject && host_err_reg_write_data[INJECT_ARM] && !inject_armed_q;
  assign inject_applied = sched_err_inject_applied || sa_err_inject_applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
      inject_memory_q <= MEM_JOB_INFO;
      inject_flip_q <= '0;
      err_sched_inject_info_valid <= 1'b0;
      err_sched_inject_result_valid <= 1'b0;
      err_sched_inject_link_valid <= 1'b0;
      err_sa_inject_valid <= 1'b0;
    end else begin
      if (write_inject && !inject_armed_q) begin
        inject_memory_q <= ecc_memory_e'(host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W]);
        inject_flip_q <= '{
            first: host_err_reg_write_data[INJECT_FIRST_LSB+:ECC_BIT_W],
            second_valid: host_err_reg_write_data[INJECT_SECOND_EN],
            second: host_err_reg_write_data[INJECT_SECOND_LSB+:ECC_BIT_W]
        };
      end

      if (inject_start) begin
        inject_armed_q <= 1'b1;
      end else if (inject_applied) begin
        inject_armed_q <= 1'b0;
      end

      err_sched_inject_info_valid <= inject_start &&
          ecc_memory_e'(host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W]) == MEM_JOB_INFO;
      err_sched_inject_result_valid <= inject_start &&
          ecc_memory_e'(host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W]) == MEM_JOB_RESULT;
      err_sched_inject_link_valid <= inject_start &&
          ecc_memory_e'(host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W]) == MEM_REORDER;
      // Every memory from the SA state on belongs to the SA cache except the reorder link
      // word, which sits in the job table.
      err_sa_inject_valid <= inject_start &&
          host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W] >= ECC_MEMORY_W'(MEM_SA_STATE) &&
          host_err_reg_write_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W] != ECC_MEMORY_W'(MEM_REORDER);
    end
  end

  assign err_sched_inject = inject_flip_q;
  assign err_sa_inject = inject_flip_q;
  assign err_sa_inject_memory = inject_memory_q;

  // Scrub pacing: one request per interval, taking turns between the two memories
  assign scrub_request = scrub_enable_q && (scrub_timer_q == '0) &&
                         !err_sched_scrub_valid && !err_sa_scrub_valid;
  assign sched_scrub_fire = err_sched_scrub_valid && sched_err_scrub_ready;
  assign sa_scrub_fire = err_sa_scrub_valid && sa_err_scrub_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b1;
      scrub_interval_q <= INTERVAL_DEFAULT;
      scrub_timer_q <= INTERVAL_DEFAULT;
      scrub_turn_sa_q <= 1'b0;
      scrub_job_q <= '0;
      scrub_entry_q <= '0;
      job_passes_q <= '0;
      sa_passes_q <= '0;
      err_sched_scrub_valid <= 1'b0;
      err_sa_scrub_valid <= 1'b0;
    end else begin
      if (write_scrub_cfg) begin
        scrub_enable_q   <= host_err_reg_write_data[0];
        scrub_interval_q <= host_err_reg_write_data[31:16];
      end

      if (write_scrub_cfg) begin
        scrub_timer_q <= host_err_reg_write_data[31:16];
      end else if (sched_scrub_fire || sa_scrub_fire) begin
        scrub_timer_q <= scrub_interval_q;
      end else if (scrub_timer_q != '0 && !err_sched_scrub_valid && !err_sa_scrub_valid) begin
        scrub_timer_q <= scrub_timer_q - 1'b1;
      end

      if (scrub_request) begin
        err_sched_scrub_valid <= !scrub_turn_sa_q;
        err_sa_scrub_valid <= scrub_turn_sa_q;
        scrub_turn_sa_q <= !scrub_turn_sa_q;
      end else begin
        if (sched_scrub_fire) begin
          err_sched_scrub_valid <= 1'b0;
        end
        if (sa_scrub_fire) begin
          err_sa_scrub_valid <= 1'b0;
        end
      end

      if (sched_scrub_fire) begin
        scrub_job_q <= (scrub_job_q == JOB_INDEX_W'(NUM_JOBS - 1)) ? '0 : scrub_job_q + 1'b1;
        if (scrub_job_q == JOB_INDEX_W'(NUM_JOBS - 1)) begin
          job_passes_q <= job_passes_q + 1'b1;
        end
      end
      if (sa_scrub_fire) begin
        scrub_entry_q <= scrub_entry_q + 1'b1;
        if (scrub_entry_q == '1) begin
          sa_passes_q <= sa_passes_q + 1'b1;
        end
      end
    end
  end

  assign err_sched_scrub_addr = SCRUB_ADDR_W'(scrub_job_q);
  assign err_sa_scrub_addr = SCRUB_ADDR_W'(scrub_entry_q);

  // Scrub results
  // Corrected errors count one per chunk, so one scrubbed word can add several
  always_comb begin
    corrected_step = '0;
    if (sched_err_scrub_result_valid) begin
      corrected_step += STEP_W'(sched_err_scrub_result.corrected);
    end
    if (sa_err_scrub_result_valid) begin
      corrected_step += STEP_W'(sa_err_scrub_result.corrected);
    end
    if (sa_err_victim_result_valid) begin
      corrected_step += STEP_W'(sa_err_victim_result.corrected);
    end
  end

  assign sched_double = sched_err_scrub_result_valid && sched_err_scrub_result.uncorrectable;
  assign sa_double = sa_err_scrub_result_valid && sa_err_scrub_result.uncorrectable;
  assign victim_double = sa_err_victim_result_valid && sa_err_victim_result.uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count_q <= '0;
      uncorrectable_count_q <= '0;
      corrected_step_q <= '0;
      double_step_q <= '0;
      last_valid_q <= 1'b0;
      last_in_sa_q <= 1'b0;
      last_memory_q <= MEM_JOB_INFO;
      last_addr_q <= '0;
      err_host_err_valid <= 1'b0;
    end else begin
      // Several memories can answer in one cycle, so a count may step by more than one. The
      // counts take a result a cycle after it arrives, so no port feeds their adders.
      corrected_step_q <= corrected_step;
      double_step_q <= 2'(sched_double) + 2'(sa_double) + 2'(victim_double);
      if (write_corrected) begin
        corrected_count_q <= '0;
      end else begin
        corrected_count_q <= saturating_sum(corrected_count_q, COUNT_W'(corrected_step_q));
      end
      if (write_uncorrectable) begin
        uncorrectable_count_q <= '0;
      end else begin
        uncorrectable_count_q <= saturating_sum(uncorrectable_count_q, COUNT_W'(double_step_q));
      end

      if (sched_double) begin
        last_valid_q  <= 1'b1;
        last_in_sa_q  <= 1'b0;
        last_memory_q <= sched_err_scrub_result.memory;
        last_addr_q   <= sched_err_scrub_result.addr;
      end else if (sa_double) begin
        last_valid_q  <= 1'b1;
        last_in_sa_q  <= 1'b1;
        last_memory_q <= sa_err_scrub_result.memory;
        last_addr_q   <= sa_err_scrub_result.addr;
      end else if (victim_double) begin
        last_valid_q  <= 1'b1;
        last_in_sa_q  <= 1'b1;
        last_memory_q <= sa_err_victim_result.memory;
        last_addr_q   <= sa_err_victim_result.addr;
      end else if (write_last) begin
        last_valid_q <= 1'b0;
      end

      err_host_err_valid <= sched_double || sched_err_timeout_report_valid ||
                            sched_err_fault_report_valid;
    end
  end

  always_ff @(posedge clk) begin
    // Timeouts come from the scheduler, which knows the job's ring
    if (sched_err_timeout_report_valid) begin
      err_host_err <= sched_err_timeout_report;
    end else if (sched_err_fault_report_valid) begin
      err_host_err <= sched_err_fault_report;
    end else if (sched_double) begin
      err_host_err <= '{
          unit: UNIT_ERR,
          code: ST_UNCORRECTABLE,
          ring: '0,
          job: JOB_W'(sched_err_scrub_result.addr),
          addr: ADDR_W'(sched_err_scrub_result.addr)
      };
    end
  end

  // Register reads, answered the cycle after the request
  always_comb begin
    read_data = '0;
    if ((host_err_reg_req_addr >= REG_STATUS_COUNT) &&
        (host_err_reg_req_addr < REG_STATUS_COUNT + AXIL_ADDR_W'(4 * NUM_STATUS))) begin
      read_data = status_count_q[host_err_reg_req_addr[5:2]];
    end else if (at(host_err_reg_req_addr, REG_ECC_INJECT)) begin
      read_data[INJECT_FIRST_LSB+:ECC_BIT_W] = inject_flip_q.first;
      read_data[INJECT_SECOND_LSB+:ECC_BIT_W] = inject_flip_q.second;
      read_data[INJECT_SECOND_EN] = inject_flip_q.second_valid;
      read_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W] = inject_memory_q;
      read_data[INJECT_ARM] = inject_armed_q;
    end else if (at(host_err_reg_req_addr, REG_SCRUB_CFG)) begin
      read_data[0] = scrub_enable_q;
      read_data[31:16] = scrub_interval_q;
    end else if (at(host_err_reg_req_addr, REG_ECC_CORRECTED)) begin
      read_data = corrected_count_q;
    end else if (at(host_err_reg_req_addr, REG_ECC_UNCORRECTABLE)) begin
      read_data = uncorrectable_count_q;
    end else if (at(host_err_reg_req_addr, REG_ECC_LAST)) begin
      read_data[15:0] = last_addr_q;
      read_data[16] = last_in_sa_q;
      read_data[INJECT_MEMORY_LSB+:ECC_MEMORY_W] = last_memory_q;
      read_data[31] = last_valid_q;
    end else if (at(host_err_reg_req_addr, REG_SCRUB_PASSES)) begin
      read_data = {sa_passes_q, job_passes_q};
    end else if (at(host_err_reg_req_addr, REG_WDOG_DMA)) begin
      read_data[WDOG_LIMIT_W-1:0] = wdog_dma_limit_q;
    end else if (at(host_err_reg_req_addr, REG_WDOG_TIMEOUTS)) begin
      read_data = timeout_count_q;
    end else begin
      read_data = wdog_read_data | quiesce_read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (host_err_reg_req_valid) begin
      err_host_reg_read_data <= read_data;
    end
  end

endmodule
