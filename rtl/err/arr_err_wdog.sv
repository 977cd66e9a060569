// Engine watchdog limits, tick and counts of the error manager
module arr_err_wdog
  import arr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] read_addr,
    output logic [AXIL_DATA_W-1:0] read_data,
    input  logic                   write_valid,
    input  logic [AXIL_ADDR_W-1:0] write_addr,
    // Limits take the low half of a register write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_DATA_W-1:0] write_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                         tick,
    output logic [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] limit,
    input  logic                                         engine_timeout_valid,
    input  logic [                            JOB_W:0] held_count
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned CLASS_INDEX_W = $clog2(NUM_WDOG_CLASS);

  // Reset limits in ticks of 1,024 cycles. The PKA's covers a P-384 verify of about
  // 5.1 million cycles, the longest job it runs, and so an RSA-4096 operation too.
  localparam logic [NUM_WDOG_CLASS-1:0][WDOG_LIMIT_W-1:0] LIMIT_DEFAULT = {
    16'd1024,  // hash
    16'd1024,  // DRBG
    16'd8192,  // PKA
    16'd1024,  // SA
    16'd1024  // ESP
  };

  logic [WDOG_ENGINE_TICK_W-1:0] prescale_q;
  logic [COUNT_W-1:0] timeout_count_q;
  logic write_limit;
  logic write_timeouts;
  logic [CLASS_INDEX_W-1:0] write_class;
  logic [CLASS_INDEX_W-1:0] read_class;

  // The limits span fewer than eight words, so the low address bits name the class
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CLASS_INDEX_W-1:0] class_at(input logic [AXIL_ADDR_W-1:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    return addr[CLASS_INDEX_W+1:2] - REG_WDOG_ENGINE_BASE[CLASS_INDEX_W+1:2];
  endfunction

  assign write_class = class_at(write_addr);
  assign read_class = class_at(read_addr);
  assign write_limit = write_valid && (write_addr >= REG_WDOG_ENGINE_BASE) &&
                       (write_addr < REG_WDOG_ENGINE_BASE + AXIL_ADDR_W'(4 * NUM_WDOG_CLASS));
  assign write_timeouts = write_valid &&
                          (write_addr[AXIL_ADDR_W-1:2] == REG_WDOG_ENGINE_TIMEOUTS[AXIL_ADDR_W-1:2]);

  // Tick and limits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick <= 1'b0;
      limit <= LIMIT_DEFAULT;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      tick <= prescale_q == '1;
      for (int class_index = 0; class_index < NUM_WDOG_CLASS; class_index++) begin
        if (write_limit && write_class == CLASS_INDEX_W'(class_index)) begin
          limit[class_index] <= write_data[WDOG_LIMIT_W-1:0];
        end
      end
    end
  end

  // Engine timeouts, cleared by any write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_count_q <= '0;
    end else if (write_timeouts) begin
      timeout_count_q <= '0;
    end else if (engine_timeout_valid && timeout_count_q != '1) begin
      timeout_count_q <= timeout_count_q + 1'b1;
    end
  end

  // Reads, 0 outside this block's offsets
  always_comb begin
    read_data = '0;
    if ((read_addr >= REG_WDOG_ENGINE_BASE) &&
        (read_addr < REG_WDOG_ENGINE_BASE + AXIL_ADDR_W'(4 * NUM_WDOG_CLASS))) begin
      read_data[WDOG_LIMIT_W-1:0] = limit[read_class];
    end else if (read_addr[AXIL_ADDR_W-1:2] == REG_WDOG_ENGINE_TIMEOUTS[AXIL_ADDR_W-1:2]) begin
      read_data = timeout_count_q;
    end else if (read_addr[AXIL_ADDR_W-1:2] == REG_WDOG_HELD[AXIL_ADDR_W-1:2]) begin
      read_data = AXIL_DATA_W'(held_count);
    end
  end

endmodule
