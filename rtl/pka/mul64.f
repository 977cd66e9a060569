rtl/common/arr_pkg.sv
rtl/pka/arr_pka_pkg.sv
rtl/pka/arr_pka_mul64.sv
