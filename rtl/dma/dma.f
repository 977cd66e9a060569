rtl/dma/arr_dma_pkg.sv
rtl/dma/arr_dma_burst_gen.sv
rtl/dma/arr_dma_rd_align.sv
rtl/dma/arr_dma_wr_pack.sv
rtl/dma/arr_dma_wr_side.sv
rtl/dma/arr_dma_stream.sv
rtl/dma/arr_dma_watchdog.sv
rtl/dma/arr_dma_axi.sv
rtl/dma/arr_dma.sv
rtl/dma/arr_dma_checker.sv
rtl/dma/arr_dma_align_checker.sv
rtl/dma/arr_dma_wr_side_checker.sv
rtl/dma/arr_dma_watchdog_checker.sv
rtl/dma/arr_dma_burst_gen_checker.sv
rtl/dma/arr_axi_checker.sv
