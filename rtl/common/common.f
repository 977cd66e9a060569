rtl/common/arr_pkg.sv
rtl/common/arr_secded_pkg.sv
rtl/common/arr_fifo.sv
rtl/common/arr_handshake_checker.sv
rtl/common/arr_fifo_checker.sv
rtl/common/arr_ram_fifo.sv
rtl/common/arr_ram_fifo_checker.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/arr_ram_1r1w_tiled.sv
rtl/common/arr_ram_1r1w.sv
rtl/common/arr_ecc_ram_1r1w.sv
rtl/common/arr_ecc_ram_1r1w_checker.sv
rtl/common/arr_reset_sync.sv
rtl/common/arr_rr_arb.sv
rtl/common/arr_reg_slice.sv
rtl/common/arr_rr_arb_checker.sv
rtl/common/arr_secded_enc.sv
rtl/common/arr_secded_dec.sv
rtl/common/arr_aes_iter.sv
rtl/common/arr_wrr_arb.sv
rtl/common/arr_wrr_arb_checker.sv
rtl/common/arr_aes_iter_checker.sv
