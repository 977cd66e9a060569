// Single-port RAM wrapper, one-cycle read latency, no write mask
module arr_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // No instance is over 4,096 bits, so this wrapper has no fakeram tiling. A larger one
  // stops at elaboration instead of being refused by the flow.
  if (WIDTH * DEPTH > 4096) begin : gen_too_large
    $error("arr_ram_1rw has no macro mapping for %0d x %0d bits", DEPTH, WIDTH);
  end

  // Behavioural model. A write returns no read data, as the ASAP7 fakeram macro.
  logic [WIDTH-1:0] memory[DEPTH]  /*verilator public*/;

  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory[addr] <= write_data;
    end
    if (enable && !write) begin
      read_data <= memory[addr];
    end
  end

endmodule
