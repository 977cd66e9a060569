// Ring quiesce state of the error manager
module arr_err_quiesce
  import arr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64
) (
    input logic clk,
    input logic rst_n,

    // Register offsets are word aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [AXIL_DATA_W-1:0] read_data,
    input  logic                   write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] write_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic              halt_valid,
    input logic [RING_W-1:0] halt_ring,
    input logic              halt_lost_info,
    input logic              ring_clear_valid,
    input logic [RING_W-1:0] ring_clear_ring
);

  localparam int unsigned MAP_W = 64;
  localparam int unsigned COUNT_W = 32;

  logic [NUM_RINGS-1:0] halted_q;
  logic [NUM_RINGS-1:0] lost_q;
  logic [COUNT_W-1:0] halt_count_q;
  logic [MAP_W-1:0] halted_map;
  logic [MAP_W-1:0] lost_map;
  logic write_halts;

  // A halted ring stays halted until its reset completes, and the scheduler has already
  // stopped its records, so this only keeps the state and cause for software
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= '0;
      lost_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (halt_valid && halt_ring == RING_W'(ring)) begin
          halted_q[ring] <= 1'b1;
          lost_q[ring] <= halt_lost_info;
        end else if (ring_clear_valid && ring_clear_ring == RING_W'(ring)) begin
          halted_q[ring] <= 1'b0;
          lost_q[ring] <= 1'b0;
        end
      end
    end
  end

  assign write_halts = write_valid &&
                       (write_addr[AXIL_ADDR_W-1:2] == REG_RING_HALTS[AXIL_ADDR_W-1:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_count_q <= '0;
    end else if (write_halts) begin
      halt_count_q <= '0;
    end else if (halt_valid && halt_count_q != '1) begin
      halt_count_q <= halt_count_q + 1'b1;
    end
  end

  // Reads, 0 outside this block's offsets
  assign halted_map = MAP_W'(halted_q);
  assign lost_map = MAP_W'(lost_q);

  always_comb begin
    read_data = '0;
    case (read_addr[AXIL_ADDR_W-1:2])
      REG_RING_HALTED_LO[AXIL_ADDR_W-1:2]: read_data = halted_map[31:0];
      REG_RING_HALTED_HI[AXIL_ADDR_W-1:2]: read_data = halted_map[63:32];
      REG_RING_LOST_LO[AXIL_ADDR_W-1:2]: read_data = lost_map[31:0];
      REG_RING_LOST_HI[AXIL_ADDR_W-1:2]: read_data = lost_map[63:32];
      REG_RING_HALTS[AXIL_ADDR_W-1:2]: read_data = halt_count_q;
      default: read_data = '0;
    endcase
  end

endmodule
