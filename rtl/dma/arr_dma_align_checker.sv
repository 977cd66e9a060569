// Merge register bounds of the realigner and packer
module arr_dma_align_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] hold_bytes
);

  assert_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_bytes < 6'd32);

endmodule

bind arr_dma_rd_align arr_dma_align_checker rd_align_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold_bytes(hold_bytes)
);

bind arr_dma_wr_pack arr_dma_align_checker wr_pack_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold_bytes(hold_bytes)
);
