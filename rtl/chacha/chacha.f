rtl/chacha/arr_chacha_pkg.sv
rtl/chacha/arr_chacha_step.sv
rtl/chacha/arr_chacha_core.sv
rtl/chacha/arr_chacha_poly_mul.sv
rtl/chacha/arr_chacha_wide_add.sv
rtl/chacha/arr_chacha_poly_final.sv
rtl/chacha/arr_chacha_poly.sv
rtl/chacha/arr_chacha_lane.sv
rtl/chacha/arr_chacha_poly_checker.sv
rtl/chacha/arr_chacha_lane_checker.sv
