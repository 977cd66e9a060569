// Burst shape and SG table accounting of the walker
module arr_dma_burst_gen_checker
  import arr_pkg::*;
  import arr_dma_pkg::*;
#(
    parameter int unsigned TABLE_W = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_valid,
    input dma_burst_t             out,
    input logic                   sg_fetch_valid,
    input dma_burst_t             sg_fetch,
    input logic       [TABLE_W:0] tables_busy
);

  logic unused_fields;

  assign unused_fields = ^{out.beats_m1, out.error, out.cmd_last, out.seq, out.job, out.slot,
                           sg_fetch.beats_m1, sg_fetch.phantom, sg_fetch.error, sg_fetch.cmd_last,
                           sg_fetch.seq, sg_fetch.job, sg_fetch.slot};

  assert_tables_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tables_busy <= (TABLE_W + 1)'(1 << TABLE_W));

  // A real burst carries bytes and stays inside its 4 KB page and 16 beats
  assert_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out.phantom |->
      out.bytes != '0 && {1'b0, out.addr[11:0]} + 13'(out.bytes) <= 13'(PAGE_BYTES)
      && 11'(out.addr[BEAT_LANE_W-1:0]) + 11'(out.bytes) <= 11'(BURST_MAX_BYTES));

  assert_fetch_shape :
  assert property (@(posedge clk) disable iff (!rst_n) sg_fetch_valid |->
      sg_fetch.bytes != '0 && {1'b0, sg_fetch.addr[11:0]} + 13'(sg_fetch.bytes) <= 13'(PAGE_BYTES));

  // Phantom bursts only pad or consume bytes, so their size follows the command alone
  assert_phantom_size :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.phantom |->
      out.bytes <= BURST_BYTES_W'(BURST_MAX_BYTES));

endmodule

bind arr_dma_burst_gen arr_dma_burst_gen_checker #(
    .TABLE_W(TABLE_W)
) burst_gen_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_valid     (out_valid),
    .out           (out),
    .sg_fetch_valid(sg_fetch_valid),
    .sg_fetch      (sg_fetch),
    .tables_busy   (tables_busy)
);
