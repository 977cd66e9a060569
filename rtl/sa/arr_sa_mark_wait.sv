// Installed fills waiting for their open mark to be acknowledged
//
// The engine installs a fill as soon as its open mark is sent and moves on. The miss
// entry is released to the lookup only when the mark's response has returned, because
// no state of the SA may change before the mark is in host memory. Marks and installs
// both run in engine order and responses return in order, so the n-th response belongs
// to the n-th install. A failed mark has already poisoned the SA through the write-back
// error path by then, and the release waits until that update has reached the lookup.
module arr_sa_mark_wait
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              install_valid,
    input  logic [MISS_W-1:0] install_id,
    input  logic              mark_done_valid,
    input  logic              hold,
    output logic              release_valid,
    output logic [MISS_W-1:0] release_id
);

  localparam int unsigned COUNT_W = MISS_W + 1;

  logic waiting_valid;
  logic [COUNT_W-1:0] responses_q;

  // FIFO occupancy is not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  arr_fifo #(
      .T    (logic [MISS_W-1:0]),
      .DEPTH(MISS_ENTRIES)
  ) waiting_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (install_valid),
      .in_ready (),
      .in_data  (install_id),
      .out_valid(waiting_valid),
      .out_ready(release_valid),
      .out_data (release_id),
      .count    ()
  );

  assign release_valid = waiting_valid && (responses_q != '0) && !hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses_q <= '0;
    end else begin
      responses_q <= responses_q + COUNT_W'(mark_done_valid) - COUNT_W'(release_valid);
    end
  end

endmodule
