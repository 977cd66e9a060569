rtl/drbg/arr_drbg_pkg.sv
rtl/drbg/arr_drbg_health.sv
rtl/drbg/arr_drbg_core.sv
rtl/drbg/arr_drbg.sv
rtl/drbg/arr_drbg_rand_arb.sv
rtl/drbg/arr_drbg_checker.sv
rtl/drbg/arr_drbg_rand_arb_checker.sv
