rtl/pka/arr_pka_pkg.sv
rtl/pka/arr_pka_curve_pkg.sv
rtl/pka/arr_pka_ucode_pkg.sv
rtl/pka/arr_pka_mul64.sv
rtl/pka/arr_pka_mont_column.sv
rtl/pka/arr_pka_mont.sv
rtl/pka/arr_pka_mem.sv
rtl/pka/arr_pka_addsub.sv
rtl/pka/arr_pka_seq.sv
rtl/pka/arr_pka_core.sv
rtl/pka/arr_pka_job_decode.sv
rtl/pka/arr_pka_job.sv
rtl/pka/arr_pka_ecc_load.sv
rtl/pka/arr_pka.sv
rtl/pka/arr_pka_mont_checker.sv
rtl/pka/arr_pka_mont_column_checker.sv
rtl/pka/arr_pka_mem_checker.sv
rtl/pka/arr_pka_seq_checker.sv
rtl/pka/arr_pka_addsub_checker.sv
rtl/pka/arr_pka_job_checker.sv
rtl/pka/arr_pka_ecc_load_checker.sv
