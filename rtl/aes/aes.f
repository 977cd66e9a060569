rtl/aes/arr_aes_pkg.sv
rtl/aes/arr_aes_key_step.sv
rtl/aes/arr_aes_round.sv
rtl/aes/arr_aes_round_checker.sv
rtl/aes/arr_aes_ghash_mul.sv
rtl/aes/arr_aes_ghash.sv
rtl/aes/arr_aes_ghash_checker.sv
rtl/aes/arr_aes_lane.sv
rtl/aes/arr_aes_lane_checker.sv
