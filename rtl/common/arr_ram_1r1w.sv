// Two-port RAM wrapper, one read and one write port, one-cycle read latency
module arr_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 256,
    // A macro even at 4,096 bits or less. Only synthesis reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          ALWAYS_MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // In synthesis, arrays over 4,096 bits go to fakeregfile macros and the rest stay in
  // flops. Simulation keeps the flop array, because the sched, SA and PKA testbenches
  // inject errors and check clearing through memory. dv/unit/common runs the tiling.
`ifdef SYNTHESIS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = ALWAYS_MACRO || ((WIDTH * DEPTH) > MACRO_MIN_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : gen_macro
    arr_ram_1r1w_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) tiled (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (read_data)
    );
  end else begin : gen_flops
    // A read of the address being written returns the old word
    logic [WIDTH-1:0] memory[DEPTH]  /*verilator public*/;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_addr] <= write_data;
      end
      if (read_enable) begin
        read_data <= memory[read_addr];
      end
    end
  end

endmodule
