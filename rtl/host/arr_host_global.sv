// Global core registers, key commands and first-error capture
//
// Error events from the units and from the host itself compete for one capture
// register. The lowest source index wins a tie, and every event that finds the
// capture taken, or loses a tie, sets the overflow bit.
module arr_host_global
  import arr_pkg::*;
  import arr_host_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter int unsigned NUM_JOBS = 256,
    parameter bit PKA_EN = 1'b1,
    parameter bit CHACHA_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                   reg_write_valid,
    input  logic [AXIL_ADDR_W-1:2] reg_write_addr,
    input  logic [AXIL_DATA_W-1:0] reg_write_data,
    input  logic [AXIL_DATA_W-1:0] reg_write_bits,
    input  logic [AXIL_ADDR_W-1:2] reg_read_addr,
    output logic [AXIL_DATA_W-1:0] reg_read_data,

    input  logic       [ERR_SOURCES-1:0] error_valid,
    input  err_event_t [ERR_SOURCES-1:0] error_event,
    output logic                         core_fatal,

    output logic              err_irq_pending,
    input  logic              err_irq_take,
    output logic [ADDR_W-1:0] err_irq_addr,
    output logic [      31:0] err_irq_data,
    output logic [ADDR_W-1:0] sa_irq_addr,
    output logic [      15:0] sa_irq_data_high,

    output logic [ADDR_W-1:0] host_sa_table_base,
    output logic              host_sa_key_load,
    output logic              host_sa_zeroize,
    input  logic              sa_host_key_loaded,
    input  logic              sa_host_zeroize_busy
);

  localparam int unsigned SA_ALIGN_W = 9;

  logic [ADDR_W-1:SA_ALIGN_W] sa_base;
  logic [31:0] scratch;

  logic capture_valid;
  logic capture_overflow;
  err_event_t capture;

  logic any_error;
  logic [$clog2(ERR_SOURCES)-1:0] winner;
  logic more_than_one;
  logic clear_capture;
  logic clear_overflow;
  logic fatal_event;

  // Global register writes
  logic write_sa_base_lo;
  logic write_sa_base_hi;
  logic write_key_cmd;
  logic write_err_status;
  logic write_err_irq_lo;
  logic write_err_irq_hi;
  logic write_err_irq_data;
  logic write_sa_irq_lo;
  logic write_sa_irq_hi;
  logic write_sa_irq_data;
  logic write_scratch;

  // Register offsets are word aligned, their low two bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at(input logic [AXIL_ADDR_W-1:2] word,
                              input logic [AXIL_ADDR_W-1:0] reg_offset);
    /* verilator lint_on UNUSEDSIGNAL */
    return word == reg_offset[AXIL_ADDR_W-1:2];
  endfunction

  assign write_sa_base_lo = reg_write_valid && at(reg_write_addr, REG_SA_BASE_LO);
  assign write_sa_base_hi = reg_write_valid && at(reg_write_addr, REG_SA_BASE_HI);
  assign write_key_cmd = reg_write_valid && at(reg_write_addr, REG_KEY_CMD);
  assign write_err_status = reg_write_valid && at(reg_write_addr, REG_ERR_STATUS);
  assign write_err_irq_lo = reg_write_valid && at(reg_write_addr, REG_ERR_IRQ_ADDR_LO);
  assign write_err_irq_hi = reg_write_valid && at(reg_write_addr, REG_ERR_IRQ_ADDR_HI);
  assign write_err_irq_data = reg_write_valid && at(reg_write_addr, REG_ERR_IRQ_DATA);
  assign write_sa_irq_lo = reg_write_valid && at(reg_write_addr, REG_SA_IRQ_ADDR_LO);
  assign write_sa_irq_hi = reg_write_valid && at(reg_write_addr, REG_SA_IRQ_ADDR_HI);
  assign write_sa_irq_data = reg_write_valid && at(reg_write_addr, REG_SA_IRQ_DATA);
  assign write_scratch = reg_write_valid && at(reg_write_addr, REG_SCRATCH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_base <= '0;
      scratch <= '0;
      err_irq_addr <= '0;
      err_irq_data <= '0;
      sa_irq_addr <= '0;
      sa_irq_data_high <= '0;
      host_sa_key_load <= 1'b0;
      host_sa_zeroize <= 1'b0;
    end else begin
      if (write_sa_base_lo) begin
        sa_base[31:SA_ALIGN_W] <= reg_write_data[31:SA_ALIGN_W];
      end
      if (write_sa_base_hi) begin
        sa_base[ADDR_W-1:32] <= reg_write_data;
      end
      if (write_scratch) begin
        scratch <= reg_write_data;
      end
      if (write_err_irq_lo) begin
        err_irq_addr[31:0] <= reg_write_data;
      end
      if (write_err_irq_hi) begin
        err_irq_addr[ADDR_W-1:32] <= reg_write_data;
      end
      if (write_err_irq_data) begin
        err_irq_data <= reg_write_data;
      end
      if (write_sa_irq_lo) begin
        sa_irq_addr[31:0] <= reg_write_data;
      end
      if (write_sa_irq_hi) begin
        sa_irq_addr[ADDR_W-1:32] <= reg_write_data;
      end
      if (write_sa_irq_data) begin
        sa_irq_data_high <= reg_write_data[31:16];
      end
      host_sa_key_load <= write_key_cmd && reg_write_bits[KEY_CMD_LOAD];
      host_sa_zeroize  <= write_key_cmd && reg_write_bits[KEY_CMD_ZEROIZE];
    end
  end

  assign host_sa_table_base = {sa_base, SA_ALIGN_W'(0)};

  // Error arbitration
  always_comb begin
    any_error = 1'b0;
    more_than_one = 1'b0;
    winner = '0;
    for (int i = ERR_SOURCES - 1; i >= 0; i--) begin
      if (error_valid[i]) begin
        more_than_one = more_than_one || any_error;
        any_error = 1'b1;
        winner = $clog2(ERR_SOURCES)'(i);
      end
    end
  end

  always_comb begin
    fatal_event = 1'b0;
    for (int i = 0; i < ERR_SOURCES; i++) begin
      if (error_valid[i] &&
          (error_event[i].code == ST_TIMEOUT || error_event[i].code == ST_UNCORRECTABLE)) begin
        fatal_event = 1'b1;
      end
    end
  end

  assign clear_capture  = write_err_status && reg_write_bits[0];
  assign clear_overflow = write_err_status && (reg_write_bits[0] || reg_write_bits[1]);

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_overflow <= 1'b0;
      core_fatal <= 1'b0;
      err_irq_pending <= 1'b0;
    end else begin
      if (any_error && (!capture_valid || clear_capture)) begin
        capture_valid <= 1'b1;
      end else if (clear_capture) begin
        capture_valid <= 1'b0;
      end

      if (any_error && ((capture_valid && !clear_capture) || more_than_one)) begin
        capture_overflow <= 1'b1;
      end else if (clear_overflow) begin
        capture_overflow <= 1'b0;
      end

      if (fatal_event) begin
        core_fatal <= 1'b1;
      end else if (clear_capture) begin
        core_fatal <= 1'b0;
      end

      if (any_error && (!capture_valid || clear_capture) && err_irq_addr != '0) begin
        err_irq_pending <= 1'b1;
      end else if (err_irq_take) begin
        err_irq_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (any_error && (!capture_valid || clear_capture)) begin
      capture <= error_event[winner];
    end
  end

  // Register reads
  always_comb begin
    reg_read_data = '0;
    unique case (reg_read_addr)
      REG_ID[AXIL_ADDR_W-1:2]: reg_read_data = BLOCK_ID;
      REG_CONFIG[AXIL_ADDR_W-1:2]: begin
        reg_read_data[0] = PKA_EN;
        reg_read_data[1] = CHACHA_EN;
        reg_read_data[15:8] = 8'(NUM_RINGS);
        reg_read_data[24:16] = 9'(NUM_JOBS);
      end
      REG_SA_BASE_LO[AXIL_ADDR_W-1:2]: reg_read_data = host_sa_table_base[31:0];
      REG_SA_BASE_HI[AXIL_ADDR_W-1:2]: reg_read_data = host_sa_table_base[ADDR_W-1:32];
      REG_KEY_STATUS[AXIL_ADDR_W-1:2]: begin
        reg_read_data[KEY_STATUS_LOADED] = sa_host_key_loaded;
        reg_read_data[KEY_STATUS_ZEROIZE_BUSY] = sa_host_zeroize_busy;
      end
      REG_ERR_STATUS[AXIL_ADDR_W-1:2]: begin
        reg_read_data[0] = capture_valid;
        reg_read_data[1] = capture_overflow;
        if (capture_valid) begin
          reg_read_data[7:4]  = capture.unit;
          reg_read_data[15:8] = capture.code;
        end
      end
      REG_ERR_INFO[AXIL_ADDR_W-1:2]: begin
        if (capture_valid) begin
          reg_read_data[7:0]  = capture.job;
          reg_read_data[13:8] = capture.ring;
        end
      end
      REG_ERR_ADDR_LO[AXIL_ADDR_W-1:2]: reg_read_data = capture_valid ? capture.addr[31:0] : '0;
      REG_ERR_ADDR_HI[AXIL_ADDR_W-1:2]:
      reg_read_data = capture_valid ? capture.addr[ADDR_W-1:32] : '0;
      REG_ERR_IRQ_ADDR_LO[AXIL_ADDR_W-1:2]: reg_read_data = err_irq_addr[31:0];
      REG_ERR_IRQ_ADDR_HI[AXIL_ADDR_W-1:2]: reg_read_data = err_irq_addr[ADDR_W-1:32];
      REG_ERR_IRQ_DATA[AXIL_ADDR_W-1:2]: reg_read_data = err_irq_data;
      REG_SA_IRQ_ADDR_LO[AXIL_ADDR_W-1:2]: reg_read_data = sa_irq_addr[31:0];
      REG_SA_IRQ_ADDR_HI[AXIL_ADDR_W-1:2]: reg_read_data = sa_irq_addr[ADDR_W-1:32];
      REG_SA_IRQ_DATA[AXIL_ADDR_W-1:2]: reg_read_data[31:16] = sa_irq_data_high;
      REG_SCRATCH[AXIL_ADDR_W-1:2]: reg_read_data = scratch;
      default: reg_read_data = '0;
    endcase
  end

endmodule
